rtl/integrity/vz_integrity_rr.sv
rtl/integrity/vz_integrity_ctr.sv
rtl/integrity/vz_integrity_log.sv
rtl/integrity/vz_integrity.sv
