rtl/formatter/ulm_formatter.sv
