rtl/lpt_pkg.sv
rtl/lpt_kalman_obs.sv
rtl/lpt_kalman_seed.sv
rtl/lpt_kalman_mul.sv
rtl/lpt_kalman_recip.sv
rtl/lpt_kalman_engine.sv
rtl/lpt_kalman.sv
dv/kalman/tb_kalman.sv
