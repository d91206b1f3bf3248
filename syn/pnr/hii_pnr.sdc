# CLOCKS, PORT BUDGETS AND ASYNCHRONOUS INPUTS
# The flow reads a copy of this file from its results folder, so hii.sdc is
# found next to the file that the flow was given
set hii_sdc_dir [file join [file dirname [file normalize $::env(SDC_FILE)]] ..]
source [file join $hii_sdc_dir hii.sdc]

# DEBUG CROSSING
# The clock groups of hii.sdc hide every path between clk_i and tck_i, path
# delays included, so layout replaces them with bounds on the crossing itself.
unset_clock_groups -asynchronous -all

# The held buses change on the same edge as the request or acknowledge that
# guards them, and the other domain takes them only once that signal has
# passed hii_sync, two of its edges later at the earliest. One clk_i period on
# the data path alone, clock trees left out, keeps every bit settled well
# before then and bounds the skew between bits.
set cdc_bound $clk_period
set_max_delay -ignore_clock_latency $cdc_bound \
  -from [get_cells {u_dbg_cdc.cmd_q*}] -to [get_clocks clk_i] \
  -comment "held command bus, settled before the clk_i side takes it"
set_max_delay -ignore_clock_latency $cdc_bound \
  -from [get_cells {u_dbg_cdc.rsp_q*}] -to [get_clocks tck_i] \
  -comment "held result bus, settled before the TCK side takes it"

# Every other crossing enters a first synchronizer flop. The same bound keeps
# those wires short, since their delay adds to the settling time of the flop.
set_max_delay -ignore_clock_latency $cdc_bound \
  -from [get_clocks clk_i] -to [get_clocks tck_i] \
  -comment "single-bit crossings into hii_sync on tck_i"
set_max_delay -ignore_clock_latency $cdc_bound \
  -from [get_clocks tck_i] -to [get_clocks clk_i] \
  -comment "single-bit crossings into hii_sync on clk_i"

# The two clocks have no phase relation, so no hold check between them means
# anything. The data-path bounds above cover the setup side.
set_false_path -hold -from [get_clocks clk_i] -to [get_clocks tck_i] \
  -comment "no phase relation between clk_i and tck_i"
set_false_path -hold -from [get_clocks tck_i] -to [get_clocks clk_i] \
  -comment "no phase relation between tck_i and clk_i"

# RESETS BEFORE PLACEMENT
# The synchronized resets reach thousands of flops through one unbuffered net
# until repair after global placement buffers it. Its recovery and removal
# checks are left out until then, so that the placer does not chase a wire
# that repair will rebuild. The flow's resize and clock tree steps take the
# exception back (time_resets.tcl), and every later step times the reset pins.
set_false_path -to [all_registers -async_pins] \
  -comment "reset pins untimed until repair buffers the reset nets"
