rtl/aut/vz_aut_pkg.sv
rtl/aut/vz_aut_kdec.sv
rtl/aut/vz_aut_net.sv
rtl/aut/vz_aut_ctrl.sv
rtl/aut/vz_aut_issue.sv
rtl/aut/vz_aut_rctl.sv
rtl/aut/vz_aut_obuf.sv
rtl/aut/vz_aut_sum.sv
rtl/aut/vz_aut_retire.sv
rtl/aut/vz_aut.sv
