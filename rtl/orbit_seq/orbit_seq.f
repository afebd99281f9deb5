rtl/orbit_seq/ulm_orbit_seq.sv
