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
set units {ulm_cmd_rx ulm_regfile ulm_orbit_seq ulm_port_rx ulm_group_reduce ulm_hist_acc ulm_aux_hist ulm_bkg_count ulm_mu
           ulm_afterglow ulm_formatter ulm_err_mgr}
set copy_modules {ulm_tmr_copy ulm_mu_front ulm_mu_bunch ulm_mu_check_reg ulm_afterglow_pedestal_copy ulm_afterglow_combine
                  ulm_fmt_copy_reg}
set_keep_hierarchy {*}$copy_modules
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

# COPY INSTANCES
# Taken before synthesis, because the queries on the mapped netlist no longer see kept instances.
set copy_instances [dict create]
foreach cell [get_cells -hierarchical -filter "is_hierarchical == 1" *] {
  set reference [get_property $cell ref_name]
  foreach module $copy_modules {
    if {[regexp "^${module}(__\\w+)?\$" $reference]} {
      dict set copy_instances [get_full_name $cell] $module
    }
  }
}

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

# COPY FLIP-FLOPS
# One line for each bit of a kept copy instance, read by the netlist flip test: the bit's flip-flop,
# output pin and polarity from the register record, and the output pins of that flip-flop if the
# register query finds it inside the instance. A flip-flop of the instance that no bit names, and an
# instance without flip-flops, get lines of their own.
proc copy_instance_of {name instances} {
  set levels [split $name /]
  for {set last [expr {[llength $levels] - 2}]} {$last >= 0} {incr last -1} {
    set instance [join [lrange $levels 0 $last] /]
    if {[dict exists $instances $instance]} {
      return $instance
    }
  }
  return ""
}

set flops [dict create]
foreach cell [all_registers -cells] {
  set name [get_full_name $cell]
  set instance [copy_instance_of $name $copy_instances]
  if {$instance ne ""} {
    set outputs {}
    foreach pin [get_pins -of_objects $cell -filter "direction == output"] {
      lappend outputs [get_name $pin]
    }
    dict set flops $instance $name [join $outputs ,]
  }
}

set bits [dict create]
set channel [open $out_dir/registers.txt]
foreach line [split [read $channel] "\n"] {
  if {$line eq "" || [string index $line 0] eq "#"} {
    continue
  }
  lassign [split $line "\t"] source fate cell pin polarity
  set instance [copy_instance_of $source $copy_instances]
  if {$instance ne ""} {
    set bit [string range $source [string length $instance/] end]
    dict lappend bits $instance [list $bit $fate $cell $pin $polarity]
  }
}
close $channel

set channel [open $out_dir/copy_flops.tsv w]
puts $channel [join {instance module bit fate flip-flop output polarity outputs} "\t"]
dict for {instance module} $copy_instances {
  set own [expr {[dict exists $flops $instance] ? [dict get $flops $instance] : {}}]
  set named [dict create]
  if {[dict exists $bits $instance]} {
    foreach entry [dict get $bits $instance] {
      lassign $entry bit fate cell pin polarity
      set outputs [expr {[dict exists $own $cell] ? [dict get $own $cell] : "-"}]
      puts $channel [join [list $instance $module $bit $fate $cell $pin $polarity $outputs] "\t"]
      dict set named $cell 1
    }
  }
  dict for {cell outputs} $own {
    if {![dict exists $named $cell]} {
      puts $channel [join [list $instance $module - - $cell - - $outputs] "\t"]
    }
  }
  if {[dict size $own] == 0} {
    puts $channel [join [list $instance $module - - - - - -] "\t"]
  }
}
close $channel
