rtl/aut/vz_aut.sv
