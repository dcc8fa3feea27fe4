rtl/vmu/vz_vmu.sv
