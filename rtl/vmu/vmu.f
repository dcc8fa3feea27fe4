rtl/vmu/vz_vmu_pkg.sv
rtl/vmu/vz_vmu_ctrl.sv
rtl/vmu/vz_vmu_const.sv
rtl/vmu/vz_vmu_key.sv
rtl/vmu/vz_vmu_issue.sv
rtl/vmu/vz_vmu_lane.sv
rtl/vmu/vz_vmu_obuf.sv
rtl/vmu/vz_vmu_retire.sv
rtl/vmu/vz_vmu.sv
