rtl/store/vz_store_pkg.sv
rtl/store/vz_store_steps.sv
rtl/store/vz_store_agen.sv
rtl/store/vz_store_issue.sv
rtl/store/vz_store_port.sv
rtl/store/vz_store_rdsched.sv
rtl/store/vz_store_csum_tree.sv
rtl/store/vz_store_csum.sv
rtl/store/vz_store_limbs.sv
rtl/store/vz_store_err.sv
rtl/store/vz_store.sv
