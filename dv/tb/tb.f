+incdir+dv/tb
+incdir+dv/tests
-f dv/model/model.f
-f dv/tb/axi/axi.f
dv/tb/hk_tb_ctl_if.sv
dv/tb/hk_tb_apb_if.sv
dv/tb/hk_tb_sym_if.sv
dv/tb/hk_tb_lbl_if.sv
dv/tb/hk_tb_pkg.sv
dv/tests/hk_top_tests_pkg.sv
dv/tb/hk_tb_top.sv
