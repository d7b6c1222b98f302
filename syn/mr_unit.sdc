# ============================================================================
# mr_unit.sdc : 425 MHz clock and boundary budget of one unit
# ============================================================================

# ----------------------------------------------------------------------------
# Clock, in ps
# ----------------------------------------------------------------------------
set clk_period 2353

create_clock -name clk -period $clk_period [get_ports clk]

# Sending unit
# Inputs are launched by flops and RAM macros of the neighboring units, which
# hang on the same clock tree as this unit's own flops. They are timed from a
# virtual clock whose source latency stands for that tree's insertion delay,
# so that hold repair does not pad the capturing flops against an ideal
# launch edge. The latency must be given as source latency, because the tool
# drops the network latency of a virtual clock once the clocks are
# propagated.
#
# Setup launches at 70 ps and hold at 35 ps, just under the earliest sink of
# any unit tree at the slow and the fast corner. OpenSTA has no input delay per
# corner, so the fast-corner hold values are also applied at the slow corner,
# where they are conservative.
set send_latency     70
set send_latency_min 35

create_clock -name clk_send -period $clk_period
set_clock_latency -source -max $send_latency     [get_clocks clk_send]
set_clock_latency -source -min $send_latency_min [get_clocks clk_send]

# ----------------------------------------------------------------------------
# Boundary budget
# ----------------------------------------------------------------------------
# A unit output comes from a flop or, for a ready, from a little logic, and
# the receiving unit may use it in its first stage. The maximum input delay
# gives the sender 30 % of the period for clock to output, a ready term and
# the wire, and the maximum output delay keeps the same share for the
# receiver's first stage. The minimum input delay is just under the fastest
# clock to output of a flop at the fast corner (32 ps for DFFHQNx1 at the
# smallest slew and load), and the minimum output delay stands for a
# receiving flop with no logic before it. Both input delays count from
# clk_send, so every input path starts at the sender's clock and no setup
# budget grows. Outputs keep the ideal clk, as the receiving unit's tree is
# left out.
set in_max_pct  0.30
set out_max_pct 0.30
set in_min      30
set out_min     0

set data_inputs [all_inputs -no_clocks]

set_input_delay  -max [expr {$clk_period * $in_max_pct}]  -clock clk_send $data_inputs
set_input_delay  -min $in_min                             -clock clk_send $data_inputs
set_output_delay -max [expr {$clk_period * $out_max_pct}] -clock clk [all_outputs]
set_output_delay -min $out_min                            -clock clk [all_outputs]

# Combinational crossings
# mr_col sends the credit charge in the cycle it decides the grant and mr_tx
# applies it in the same cycle, and mr_tx drives the output arbiter's ready
# from its output register and out_ready. Neither end of these ports is a
# flop, so the period is split evenly between the two units.
set split_pct   0.50
set split_ports {credit.charge_* out.ready}

set_input_delay  -max [expr {$clk_period * $split_pct}] -clock clk_send \
  [get_ports -quiet -filter "direction == input" $split_ports]
set_output_delay -max [expr {$clk_period * $split_pct}] -clock clk \
  [get_ports -quiet -filter "direction == output" $split_ports]

# ----------------------------------------------------------------------------
# Drive and load
# ----------------------------------------------------------------------------
# rst_n keeps an ideal driver. Its fanout tree is built at placement, and
# before that one unbuffered net reaches every flop of the unit. The output
# load is about four gate inputs, in fF.
set driven_inputs {}
foreach port $data_inputs {
  if {[get_full_name $port] ne "rst_n"} {
    lappend driven_inputs $port
  }
}
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $driven_inputs
set_load 2.0 [all_outputs]
