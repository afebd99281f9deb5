rtl/formatter/ulm_fmt_pkg.sv
rtl/formatter/ulm_fmt_slot_ram.sv
rtl/formatter/ulm_fmt_slot_access.sv
rtl/formatter/ulm_fmt_copy_reg.sv
rtl/formatter/ulm_fmt_aux_decode.sv
rtl/formatter/ulm_fmt_sender.sv
rtl/formatter/ulm_fmt_guard.sv
rtl/formatter/ulm_fmt_fields.sv
rtl/formatter/ulm_fmt_skip.sv
rtl/formatter/ulm_fmt_events.sv
rtl/formatter/ulm_fmt_schedule.sv
rtl/formatter/ulm_formatter.sv
