+incdir+rtl/include
-CFLAGS -O2
dv/model/omq_ref_pkg.sv
dv/model/omq_gen_pkg.sv
dv/model/omq_dump_pkg.sv
dv/model/selftest/tb_model.sv
