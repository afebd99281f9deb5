-f rtl/ulm.f
-f dv/ram/ram_models.f
-f dv/checkers/checkers.f
+incdir+dv/env
+incdir+dv/top
+incdir+dv/upset
dv/env/ulm_env_pkg.sv
dv/top/ulm_top_checker.sv
dv/top/tb_top.sv
