rtl/lpt_pkg.sv
rtl/lpt_tx_frame.sv
