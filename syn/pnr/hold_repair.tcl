# Hold repair budget

# Raise the resizer's buffer budget before clock tree synthesis and global
# routing. Every write-data and write-mask pin of a fakeregfile macro asks
# 50 ps of hold at both corners and is fed straight from a wrapper register,
# so a macro-heavy top (the write buffer, the corrector's line store) needs
# two to four hold buffers per macro pin at BC. The default budget of 20% of
# the cell count stops the repair short of that with RSZ-0060.
if { [info procs hf_repair_timing_base] eq "" } {
  rename repair_timing_helper hf_repair_timing_base
  proc repair_timing_helper { args } {
    hf_repair_timing_base {*}$args -max_buffer_percent 100
  }
}
