dv/tb/ahs_tb_pkg.sv
dv/cdb/tb/ahs_cdb_tb_pkg.sv
dv/cdb/tb/regs_sv.sv
