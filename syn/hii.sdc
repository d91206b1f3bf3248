# CORE CLOCK
# 64 MHz on IHP SG13G2, timed at the slow corner (1.08 V, 125 C)
set clk_period 15.625

# A unit without registers, such as hii_decode, has no clock port and is timed
# from port to port against a virtual clk_i
if {[llength [get_ports -quiet clk_i]] > 0} {
  create_clock -name clk_i -period $clk_period [get_ports clk_i]
} else {
  create_clock -name clk_i -period $clk_period
}

# Jitter and a margin for the clock tree that synthesis does not build
set_clock_uncertainty -setup 0.30 [get_clocks clk_i]
set_clock_uncertainty -hold 0.10 [get_clocks clk_i]
set_clock_transition 0.25 [get_clocks clk_i]

# JTAG CLOCK
# The TAP runs on tck_i (up to 10 MHz) with no phase relation to clk_i, so the
# two domains are exclusive and meet only in the handshake crossing.
set tck_period 100.0
set jtag_top [expr {[llength [get_ports -quiet tck_i]] > 0}]

if {$jtag_top} {
  create_clock -name tck_i -period $tck_period [get_ports tck_i]
  set_clock_groups -asynchronous -group [get_clocks clk_i] -group [get_clocks tck_i]
}

# PORT BUDGETS
# Shares of the period taken by logic outside the block being timed. A unit
# port leaves or reaches another unit of the core, so 30 % is kept for that
# unit's logic on each side. The minimum of 5 % is for hold checks in layout.
set in_max_share 0.30
set in_min_share 0.05
set out_max_share 0.30
set out_min_share 0.05

set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

set_input_delay -max [expr {$in_max_share * $clk_period}] -clock clk_i $data_inputs
set_input_delay -min [expr {$in_min_share * $clk_period}] -clock clk_i $data_inputs
set_output_delay -max [expr {$out_max_share * $clk_period}] -clock clk_i $data_outputs
set_output_delay -min [expr {$out_min_share * $clk_period}] -clock clk_i $data_outputs

# PORT LOADS
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs
set_load 0.02 $data_outputs

# ASYNCHRONOUS INPUTS OF THE TOP
# At the top, rst_ni only reaches hii_rst_sync, whose outputs are the timed
# resets of the clk_i domain, so the port itself needs no recovery check. irq_i enters
# through hii_sync. trst_ni clears the TAP and the TCK side of the debug
# crossing directly and reaches clk_i only through the reset synchronizer of
# the debug registers. Its recovery and removal against tck_i are left untimed,
# because the host holds TCK low for at least half a period around the release.
# Inside the core rst_ni is the synchronized reset and stays timed.
if {$jtag_top} {
  set_false_path -from [get_ports {rst_ni trst_ni}]
  set_false_path -from [get_ports irq_i*]
}

# RAM ENABLE GATES
# The RAM wrapper closes every macro enable with the early reset (sync_q) at
# the pins. The rest of the domain takes the reset from late_q at the next
# clk_i edge, so an address or data pin moves only after that edge. The path
# from sync_q to the enable pins is held to 3 ns, so that the gate is closed
# long before the edge after, at which a moved pin would be sampled. late_q
# drives the reset pins as an ordinary clk_i register, with recovery and
# removal timed.
set ram_gate_delay 3.0

if {$jtag_top} {
  set reset_flop [get_cells -quiet u_rst_sync.sync_q*]
  set ram_enables [get_pins -hierarchical -quiet {*u_macro/A_MEN *u_macro/A_WEN *u_macro/A_REN}]
  if {[llength $reset_flop] != 1 || [llength $ram_enables] == 0} {
    error "hii.sdc: reset synchronizer or SRAM enable pins not found"
  }
  set_max_delay $ram_gate_delay -from $reset_flop -to $ram_enables
}

# JTAG PORTS
# The host drives TMS and TDI from the falling edge of TCK and samples TDO on the
# rising edge, and TDO changes on the falling edge (IEEE 1149.1). Each port path
# thus has half a TCK period (50 ns), of which the host keeps 30 % of the period.
if {$jtag_top} {
  set jtag_inputs [get_ports {tms_i tdi_i}]
  set jtag_outputs [get_ports {tdo_o tdo_oe_o}]
  set_input_delay -max [expr {$in_max_share * $tck_period}] -clock tck_i -clock_fall $jtag_inputs
  set_input_delay -min [expr {$in_min_share * $tck_period}] -clock tck_i -clock_fall $jtag_inputs
  set_output_delay -max [expr {$out_max_share * $tck_period}] -clock tck_i $jtag_outputs
  set_output_delay -min [expr {$out_min_share * $tck_period}] -clock tck_i $jtag_outputs
}
