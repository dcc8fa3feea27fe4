rtl/bcu/vz_bcu.sv
