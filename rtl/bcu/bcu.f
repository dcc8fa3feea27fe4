rtl/bcu/vz_bcu_pkg.sv
rtl/bcu/vz_bcu_recip.sv
rtl/bcu/vz_bcu_const.sv
rtl/bcu/vz_bcu_queue.sv
rtl/bcu/vz_bcu_ctrl.sv
rtl/bcu/vz_bcu_issue.sv
rtl/bcu/vz_bcu_rdpath.sv
rtl/bcu/vz_bcu_mac.sv
rtl/bcu/vz_bcu_reduce.sv
rtl/bcu/vz_bcu_obuf.sv
rtl/bcu/vz_bcu_retire.sv
rtl/bcu/vz_bcu.sv
