rtl/ntt/vz_ntt_pkg.sv
rtl/ntt/vz_ntt_agen.sv
rtl/ntt/vz_ntt_bfly.sv
rtl/ntt/vz_ntt_column.sv
rtl/ntt/vz_ntt_seed.sv
rtl/ntt/vz_ntt_twiddle.sv
rtl/ntt/vz_ntt_issue.sv
rtl/ntt/vz_ntt_rdpath.sv
rtl/ntt/vz_ntt_obuf.sv
rtl/ntt/vz_ntt_sum.sv
rtl/ntt/vz_ntt_ctrl.sv
rtl/ntt/vz_ntt_retire.sv
rtl/ntt/vz_ntt.sv
