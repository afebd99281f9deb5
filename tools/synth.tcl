# ARGUMENTS
lassign $argv file_list sdc_file out_dir threads
set libraries [lrange $argv 4 end]

# FILE LIST
proc read_file_list {path} {
  set channel [open $path]
  set text [read $channel]
  close $channel
  set result [dict create files {} defines {}]
  foreach line [split $text "\n"] {
    set line [string trim [regsub {//.*$} $line {}]]
    if {$line eq ""} {
      continue
    }
    if {[regexp {^-f\s+(\S+)$} $line -> nested]} {
      set inner [read_file_list $nested]
      dict lappend result files {*}[dict get $inner files]
      dict lappend result defines {*}[dict get $inner defines]
    } elseif {[regexp {^\+define\+(.+)$} $line -> body]} {
      foreach define [split [string trimright $body +] +] {
        dict lappend result defines $define
      }
    } else {
      dict lappend result files $line
    }
  }
  return $result
}

set sources [read_file_list $file_list]
file mkdir $out_dir

# LIBRARIES
# The macros' files come last because the first file sets the time unit. The cells use ps, the macros ns.
set_thread_count $threads
foreach library $libraries {
  read_liberty $library
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# HIERARCHY
# Every copy of a triplicated register keeps its own instance, so equal copies are never joined. The
# same holds for the two compared copies of the mu unit's front end and bunch path, its integral
# output check register, the afterglow unit's second pedestal sum and the formatter's second
# registers.
set units {ulm_cmd_rx ulm_regfile ulm_orbit_seq ulm_port_rx ulm_group_reduce ulm_hist_acc ulm_aux_hist ulm_mu
           ulm_afterglow ulm_formatter ulm_err_mgr}
set_keep_hierarchy ulm_tmr_copy ulm_mu_front ulm_mu_bunch ulm_mu_check_reg ulm_afterglow_pedestal_copy \
    ulm_fmt_copy_reg
set_keep_hierarchy {*}$units
set_design_rules -same_polarity
set_reset_inputs rst_n

# REGISTERS
# Equal and constant registers stay. Without this the three copies of the coefficient store's flip-flop
# array were joined into one, and error flags that compare equal registers became constants, because
# the kept instances above do not cover copies that are written inside one module.
set_keep_registers

# DESIGN
set read_options {}
foreach define [dict get $sources defines] {
  lappend read_options -define $define
}
read_rtl -top ulm_top {*}$read_options {*}[dict get $sources files]
read_sdc $sdc_file

# SYNTHESIS
# The build times the netlist with ideal clocks and no buffering, where a few long carry chains came out
# tens of ps short while the tool's own layout estimate met them. Synthesis aims at 92% of the period
# to leave that margin; the check itself still uses the full period. At 95% the same hist bank path
# came out between +24 and -27 ps from one build to the next as other units changed.
set_layout_estimate -figures {aim 0.92}
# The stages guide the equivalence check and do not change the netlist.
synthesize -removed $out_dir/removed.txt -stages $out_dir/stages

# REPORTS
report_results > $out_dir/results.txt
report_cell_usage > $out_dir/cells.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_checks -path_count 10 > $out_dir/paths.txt
report_checks -path_count 1000000 -format end > $out_dir/endpoints.txt
write_register_record $out_dir/registers.txt
write_netlist $out_dir/ulm_top.v

# WORST SLACK
# This is the slack of the netlist as written, with ideal clocks and no repair. The estimate of the layout
# is usually better, but the build checks this figure so that a path that only repair could save still fails.
set channel [open $out_dir/worst_slack.txt w]
puts $channel [worst_slack -max]
close $channel
