# Match core at four entries. The queue and hold tasks are unbounded proofs.
# The copy task is a bounded model check to a depth of 18 cycles from reset,
# and the reach task shows which cases that depth covers. The expire task is
# bounded to 15 cycles from reset because PDR does not converge on it.
[tasks]
queue
hold
expire
copy
reach

[options]
queue: mode prove
hold: mode prove
expire: mode bmc
expire: depth 15
copy: mode bmc
copy: depth 18
reach: mode cover
reach: depth 18

[engines]
queue: abc pdr
hold: abc pdr
expire: abc bmc3
copy: abc bmc3
reach: smtbmc yices

[script]
queue: read_slang -D SYNTHESIS -D CHECK_QUEUE --top mel_match_buffer_formal mel_pkg.sv mel_prio_enc.sv mel_match_buffer.sv mel_match_buffer_formal.sv
hold: read_slang -D SYNTHESIS -D CHECK_HOLD --top mel_match_buffer_formal mel_pkg.sv mel_prio_enc.sv mel_match_buffer.sv mel_match_buffer_formal.sv
expire: read_slang -D SYNTHESIS -D CHECK_EXPIRE --top mel_match_buffer_formal mel_pkg.sv mel_prio_enc.sv mel_match_buffer.sv mel_match_buffer_formal.sv
copy: read_slang -D SYNTHESIS -D CHECK_COPY --top mel_match_buffer_formal mel_pkg.sv mel_prio_enc.sv mel_match_buffer.sv mel_match_buffer_formal.sv
reach: read_slang -D SYNTHESIS -D CHECK_COPY -D COVER_REACH --top mel_match_buffer_formal mel_pkg.sv mel_prio_enc.sv mel_match_buffer.sv mel_match_buffer_formal.sv
prep -top mel_match_buffer_formal

[files]
../../rtl/mel_pkg.sv
../../rtl/prim/mel_prio_enc.sv
../../rtl/mel_match_buffer.sv
mel_match_buffer_formal.sv
