rtl/pkg/vz_pkg.sv
-f rtl/common/common.f
-f rtl/cmd/cmd.f
-f rtl/load/load.f
-f rtl/store/store.f
-f rtl/spad/spad.f
-f rtl/ntt/ntt.f
-f rtl/vmu/vmu.f
-f rtl/aut/aut.f
-f rtl/bcu/bcu.f
-f rtl/integrity/integrity.f
rtl/top/vz_top.sv
