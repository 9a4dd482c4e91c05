# Match core at four entries with a match queue of two
# prove: every property with the invariants its induction needs, unbounded
# reach: cover run from reset showing that the proven cases occur
[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 4
reach: mode cover
reach: depth 20
timeout 600

[engines]
smtbmc yices

[script]
prove: read_slang -D SYNTHESIS -D CHECK_INVARIANTS -D CHECK_QUEUE -D CHECK_HOLD -D CHECK_PENDING -D CHECK_COPY -D CHECK_EXPIRE -D CHECK_FAR --top mel_match_buffer_formal mel_pkg.sv mel_prio_enc.sv mel_match_buffer.sv mel_match_buffer_formal.sv
reach: read_slang -D SYNTHESIS -D COVER_REACH --top mel_match_buffer_formal mel_pkg.sv mel_prio_enc.sv mel_match_buffer.sv mel_match_buffer_formal.sv
prep -top mel_match_buffer_formal
# Map the memories to flops. The far-candidate array (16 slots of four
# places) otherwise goes to the solver as an SMT array with 128 write ports
# per step, and the cover search stalls after step 7.
memory_map

[files]
../../rtl/mel_pkg.sv
../../rtl/prim/mel_prio_enc.sv
../../rtl/mel_match_buffer.sv
mel_match_buffer_formal.sv
