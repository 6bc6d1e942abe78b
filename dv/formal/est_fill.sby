[tasks]
prove
wide
reach

[options]
prove: mode prove
prove: depth 12
wide: mode bmc
wide: depth 10
reach: mode cover
reach: depth 12

[engines]
prove: abc pdr
wide: smtbmc bitwuzla
reach: smtbmc bitwuzla

[script]
read_slang --ignore-assertions -G Cfg=lpt_est_fill_formal_pkg::TwoRowCfg lpt_pkg.sv lpt_est_pkg.sv lpt_est_fill_formal_pkg.sv lpt_ram_1rw.sv lpt_ram_1r1w.sv lpt_est_mul.sv lpt_est_fresh.sv lpt_est_lane.sv lpt_est_fill_props.sv lpt_est_fill_bind.sv --top lpt_est_lane
prove: read_slang -G Cfg=lpt_est_fill_formal_pkg::TwoRowCfg lpt_pkg.sv lpt_est_pkg.sv lpt_est_fill_formal_pkg.sv lpt_est_fill_formal.sv --top lpt_est_fill_formal
wide: read_slang -G Cfg=lpt_est_fill_formal_pkg::TwoRowCfg -G SeqBits=64 -G LoadBits=8 -G PriceBits=32 lpt_pkg.sv lpt_est_pkg.sv lpt_est_fill_formal_pkg.sv lpt_est_fill_formal.sv --top lpt_est_fill_formal
reach: read_slang -G Cfg=lpt_est_fill_formal_pkg::TwoRowCfg -G Covers=1 lpt_pkg.sv lpt_est_pkg.sv lpt_est_fill_formal_pkg.sv lpt_est_fill_formal.sv --top lpt_est_fill_formal
hierarchy -top lpt_est_fill_formal
# the property does not read the products, the slot records or the weights,
# so the multipliers and both tables are cut out and their outputs left free
cutpoint lpt_est_lane/w:product lpt_est_lane/w:record_rdata lpt_est_lane/w:weight_rdata
flatten
cd lpt_est_fill_formal
connect -set refused u_dut.u_fill_props.refused_o
connect -set written u_dut.u_fill_props.written_o
connect -set product u_dut.u_fill_props.product_o
connect -set decided u_dut.u_fill_props.decided_o
connect -set stale u_dut.u_fill_props.stale_o
connect -set refused_forward u_dut.u_fill_props.refused_forward_o
connect -set applied_wrap u_dut.u_fill_props.applied_wrap_o
connect -set applied_wrap_forward u_dut.u_fill_props.applied_wrap_forward_o
connect -set refused_wrap u_dut.u_fill_props.refused_wrap_o
connect -set applied_half u_dut.u_fill_props.applied_half_o
cd ..
# a read of the row being written gives x, as in the macros, and is left free
setundef -undriven -anyseq
reach: chformal -assert -remove
prep -top lpt_est_fill_formal
# the zero upper bits of the narrowed load counts and prices become constants
opt -full

[files]
rtl/lpt_pkg.sv
rtl/lpt_est_pkg.sv
rtl/lpt_ram_1rw.sv
rtl/lpt_ram_1r1w.sv
rtl/lpt_est_mul.sv
rtl/lpt_est_fresh.sv
rtl/lpt_est_lane.sv
dv/formal/lpt_est_fill_formal_pkg.sv
dv/formal/lpt_est_fill_props.sv
dv/formal/lpt_est_fill_bind.sv
dv/formal/lpt_est_fill_formal.sv
