[options]
mode bmc
depth 26

[engines]
abc bmc3

[script]
read_slang --ignore-assertions -G Cfg=lpt_pkg::ReducedCfg lpt_pkg.sv lpt_crc_pkg.sv lpt_fifo.sv lpt_tx_regs.sv lpt_tx_csum.sv lpt_tx_frame.sv lpt_tx_pcs.sv lpt_order_tx.sv lpt_order_tx_props.sv --top lpt_order_tx --top lpt_order_tx_props
read_slang lpt_pkg.sv lpt_order_tx_formal.sv --top lpt_order_tx_formal
hierarchy -top lpt_order_tx_formal
# The template and the host frame buffer take any value in any cycle, which
# covers every start value and every write. Their reset values are not used.
flatten
cutpoint lpt_order_tx_formal/w:u_dut.u_regs.template_q lpt_order_tx_formal/w:u_dut.u_regs.host_buf_q
prep -top lpt_order_tx_formal

[files]
rtl/lpt_pkg.sv
rtl/lpt_crc_pkg.sv
rtl/lpt_fifo.sv
rtl/lpt_tx_regs.sv
rtl/lpt_tx_csum.sv
rtl/lpt_tx_frame.sv
rtl/lpt_tx_pcs.sv
rtl/lpt_order_tx.sv
dv/formal/lpt_order_tx_props.sv
dv/formal/lpt_order_tx_formal.sv
