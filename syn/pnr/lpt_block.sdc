set clock_period 2560
create_clock -name clk -period $clock_period [get_ports clk]

# Port budgets
#
# A signal between two units leaves a register of one block and reaches a
# register of another, so its path must fit one period across both layouts.
# Each such signal is given the time after the clock edge by which it is valid
# at the boundary. The driving block must meet that time at its output, and
# the receiving block takes it as its input delay, so the two layouts
# together never take more than 2,560 ps.
#
# Both times count from the clock at a register of the block, not at its
# clock port, because the chip's clock tree brings every register of every
# block the same latency. Timed from the port, a block's own tree latency
# (up to about 540 ps in the index estimator) would be taken from its outputs
# and wrongly given to its inputs.
#
# Every unit output but those listed below comes from a register. Timed from
# their ports after synthesis, nine blocks showed at most about 320 ps of
# logic or fanout behind it (the control block's register requests), so the
# default arrival is 640 ps. This leaves 1,920 ps behind each input, where up
# to about 1,400 ps of logic (feed decoder and header parser beats, event log
# records) was found before the first register. The reset comes from the
# two-stage synchronizer of lpt_top, so it is timed like any other registered
# input (recovery and removal).
set default_arrival 640
set reference [lindex [all_registers -edge_triggered -clock_pins] 0]

# least arrival of every port, which the driving block must keep and the
# receiving block may count on
set min_arrival 50

proc input_arrival {ports arrival} {
  global min_arrival reference
  if {[llength $ports]} {
    set_input_delay -clock clk -reference_pin $reference -max $arrival $ports
    set_input_delay -clock clk -reference_pin $reference -min $min_arrival $ports
  }
}

proc output_arrival {ports arrival} {
  global clock_period min_arrival reference
  if {[llength $ports]} {
    set_output_delay -clock clk -reference_pin $reference -max [expr {$clock_period - $arrival}] $ports
    set_output_delay -clock clk -reference_pin $reference -min [expr {-$min_arrival}] $ports
  }
}

input_arrival [all_inputs -no_clocks] $default_arrival
output_arrival [all_outputs] $default_arrival

# A register target answers in the cycle of the request, so the response is
# logic of the request inside the unit, and the control block then merges the
# responses of every target before its register. The request leaves a register
# of the control block (default arrival). The response is given 1,800 ps,
# which leaves a unit 1,160 ps from request to response and the control block
# 760 ps from response to register (about 470 ps of logic). At 1,600 ps the
# feed decoders' synthesis met the request-to-response path by only 4 to 8 ps.
output_arrival [get_ports -quiet *reg_rsp_o*] 1800
input_arrival [get_ports -quiet reg_rsp_i*] 1800

# The order transmitter's room flag is logic of the order it takes in this
# cycle (order_i.valid), and the risk gate checks it before its order
# register. The flag is given 1,280 ps, 640 ps on each side.
output_arrival [get_ports -quiet order_room_o] 1280
input_arrival [get_ports -quiet order_room_i] 1280

# A session failure crosses three blocks in one cycle. It leaves a register
# of the session unit, the failover unit passes it on as fo_o.fail, and the
# transmitter turns a report of that cycle into an orphan (report_o.resolve)
# before the risk gate and the event log register it. The failover state is
# given 960 ps and the report 1,280 ps, which leaves 320 ps each to the
# failover unit and the transmitter. No other block has ports of these names.
output_arrival [get_ports -quiet fo_o*] 960
input_arrival [get_ports -quiet {fo_i* fail_i down_i}] 960
output_arrival [get_ports -quiet report_o*] 1280
input_arrival [get_ports -quiet {sent_i* report_i*}] 1280

# The failover halt reaches the risk gate's halt output in the same cycle
# (fo_i.halt), and the decision unit checks that halt before its register.
# The halt is given 1,280 ps, 320 ps after the failover state. Only the risk
# gate has the failover state among its inputs, and the session units keep
# the default for their own halt outputs.
if {[llength [get_ports -quiet fo_i*]]} {
  output_arrival [get_ports halt_o] 1280
}
input_arrival [get_ports -quiet halt_i] 1280
