set clock_period 2560
create_clock -name clk -period $clock_period [get_ports clk]

# Port budgets
#
# A signal between two units is launched by a register of one block and
# captured by a register of another, so its path must fit one period across
# both layouts. Each such signal is given the time after the clock edge by
# which it is valid at the boundary. The block that drives it sees that time
# as its output budget (output delay of the period less that time), and the
# block that receives it sees it as its input delay, so the two layouts
# together never take more than 2,560 ps.
#
# Every unit output but those listed below comes straight from a register,
# which with the clock tree, a port buffer and the wire across the chip
# arrives well within 640 ps, so the default arrival is 640 ps. This leaves
# 1,920 ps behind each input port, where up to about 1,400 ps of logic (parser
# beat, decoder beat and the event log's report inputs) sits before the first
# register. The reset comes from the two-stage synchronizer of lpt_top, so it
# is timed like any other registered input (recovery and removal).
set default_arrival 640

# minimum arrival of every port: the clock-to-output time of a register at the
# fast corner, which both blocks of a crossing take as the least delay
set min_arrival 50

proc input_arrival {pattern arrival} {
  global min_arrival
  set ports [get_ports -quiet $pattern]
  if {[llength $ports]} {
    set_input_delay -clock clk -max $arrival $ports
    set_input_delay -clock clk -min $min_arrival $ports
  }
}

proc output_arrival {pattern arrival} {
  global clock_period min_arrival
  set ports [get_ports -quiet $pattern]
  if {[llength $ports]} {
    set_output_delay -clock clk -max [expr {$clock_period - $arrival}] $ports
    set_output_delay -clock clk -min [expr {-$min_arrival}] $ports
  }
}

set_input_delay -clock clk -max $default_arrival [all_inputs -no_clocks]
set_input_delay -clock clk -min $min_arrival [all_inputs -no_clocks]
set_output_delay -clock clk -max [expr {$clock_period - $default_arrival}] [all_outputs]
set_output_delay -clock clk -min [expr {-$min_arrival}] [all_outputs]

# A register target answers in the cycle of the request, so the response is
# logic of the request inside the unit, and the control block then merges the
# responses of 23 targets before its register. The request leaves a register
# of the control block (default arrival). The response is given 1,800 ps,
# which leaves a unit 1,160 ps from request to response (the feed decoder's
# read multiplexer takes about 900 ps) and the control block 760 ps from
# response to register (about 470 ps of logic).
output_arrival *reg_rsp_o* 1800
input_arrival reg_rsp_i* 1800

# The order transmitter's room flag is logic of the order it takes in this
# cycle (order_i.valid), and the risk gate checks it before its order
# register. The flag is given 1,280 ps, 640 ps on each side.
output_arrival order_room_o 1280
input_arrival order_room_i 1280
