rtl/lpt_tx_regs.sv
rtl/lpt_tx_csum.sv
rtl/lpt_tx_frame.sv
rtl/lpt_tx_pcs.sv
rtl/lpt_order_tx.sv
