-f rtl/ulm_pnr.f
-f dv/ram/ram_models.f
dv/netlist/tb_reset_from_x.sv
