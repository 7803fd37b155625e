+incdir+rtl/tf/include
rtl/tf/ahs_tf_fit_rom.v
rtl/tf/ahs_tf_add.v
rtl/tf/ahs_tf_mul.v
rtl/tf/ahs_tf_delay.v
rtl/tf/ahs_tf_rsqrt.v
rtl/tf/ahs_tf_recip.v
rtl/tf/ahs_tf_fit.v
rtl/tf/sva/ahs_tf_fit_chk.sv
dv/tb/ahs_tb_pkg.sv
dv/tf/model/ahs_tf_model_pkg.sv
dv/tf/tb/ahs_tf_tb_pkg.sv
dv/tf/unit/fit/tb_tf_fit.sv
