+incdir+rtl/include
dv/regs/regs_sv.sv
