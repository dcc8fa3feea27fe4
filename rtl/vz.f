rtl/pkg/vz_pkg.sv
-f rtl/common/common.f
rtl/cmd/vz_cmd.sv
rtl/load/vz_load.sv
rtl/store/vz_store.sv
rtl/spad/vz_spad.sv
rtl/ntt/vz_ntt.sv
rtl/integrity/vz_integrity.sv
rtl/top/vz_top.sv
