rtl/cmd/vz_cmd_pkg.sv
rtl/cmd/vz_cmd_regs.sv
rtl/cmd/vz_cmd_modtab.sv
rtl/cmd/vz_cmd_valid.sv
rtl/cmd/vz_cmd_fetch.sv
rtl/cmd/vz_cmd_jobs.sv
rtl/cmd/vz_cmd_alloc.sv
rtl/cmd/vz_cmd_disp.sv
rtl/cmd/vz_cmd_retire.sv
rtl/cmd/vz_cmd.sv
