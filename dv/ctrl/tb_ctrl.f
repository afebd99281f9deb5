-f rtl/ulm.f
-f dv/ram/ram_models.f
dv/ctrl/tb_ctrl.sv
