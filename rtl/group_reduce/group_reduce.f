rtl/group_reduce/ulm_group_reduce.sv
