rtl/load/vz_load_pkg.sv
rtl/load/vz_load_queue.sv
rtl/load/vz_load_ctx.sv
rtl/load/vz_load_burst.sv
rtl/load/vz_load_port.sv
rtl/load/vz_load_sum.sv
rtl/load/vz_load_limbs.sv
rtl/load/vz_load_spadwr.sv
rtl/load/vz_load_err.sv
rtl/load/vz_load_key_win.sv
rtl/load/vz_load_key.sv
rtl/load/vz_load_const.sv
rtl/load/vz_load_read.sv
rtl/load/vz_load_steps.sv
rtl/load/vz_load_lookup.sv
rtl/load/vz_load.sv
