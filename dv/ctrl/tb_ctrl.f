-f rtl/ulm.f
-f dv/ram/ram_models.f
-f dv/checkers/checkers.f
dv/ctrl/tb_ctrl.sv
