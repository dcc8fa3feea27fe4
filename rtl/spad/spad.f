rtl/spad/vz_spad_arb.sv
rtl/spad/vz_spad_side.sv
rtl/spad/vz_spad_bank.sv
rtl/spad/vz_spad_scrub.sv
rtl/spad/vz_spad.sv
