rtl/afterglow/ulm_afterglow_pkg.sv
rtl/afterglow/ulm_afterglow_lane.sv
rtl/afterglow/ulm_afterglow_datapath.sv
rtl/afterglow/ulm_afterglow_divider.sv
rtl/afterglow/ulm_afterglow_fetch.sv
rtl/afterglow/ulm_afterglow_guard.sv
rtl/afterglow/ulm_afterglow_pedestal_copy.sv
rtl/afterglow/ulm_afterglow_class.sv
rtl/afterglow/ulm_afterglow_combine.sv
rtl/afterglow/ulm_afterglow.sv
