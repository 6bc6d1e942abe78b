rtl/lpt_pkg.sv
rtl/lpt_fut_book.sv
dv/fut_book/tb_fut_book.sv
