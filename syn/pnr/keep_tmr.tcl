# Keep the three copies of every voted register
# All copies load the same value, so opt_merge would fold them into one flop.
if { [regexp {mel_tmr_reg} [tee -q -s result.string ls]] } {
  setattr -set keep 1 {mel_tmr_reg*/t:*dff*}
}
