rtl/lpt_pkg.sv
rtl/lpt_crc_pkg.sv
rtl/lpt_fifo.sv
rtl/lpt_tx_regs.sv
rtl/lpt_tx_csum.sv
rtl/lpt_tx_frame.sv
rtl/lpt_tx_pcs.sv
rtl/lpt_order_tx.sv
+incdir+dv/order_tx
dv/order_tx/order_tx_ref_pkg.sv
dv/formal/lpt_order_tx_props.sv
dv/formal/lpt_order_tx_bind.sv
dv/order_tx/tb_order_tx.sv
