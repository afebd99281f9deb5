rtl/orbit_seq/ulm_orbit_phase.sv
rtl/orbit_seq/ulm_orbit_scan.sv
rtl/orbit_seq/ulm_orbit_seq.sv
