# Synthesis at the ASAP7 slow corner
#   gatesyn tools/synth.tcl OUT_DIR [FILE_LIST] [THREADS] [TOP] [NAME=VALUE ..] [aim=SHARE] [seed=N]
#                           [equiv]

set out_dir   [lindex $argv 0]
set file_list [expr {[llength $argv] > 1 ? [lindex $argv 1] : "rtl/kl_default.f"}]
set threads   [expr {[llength $argv] > 2 ? [lindex $argv 2] : 2}]
set top       [expr {[llength $argv] > 3 ? [lindex $argv 3] : "kl_top"}]

# Words after the top: parameter overrides, the share of the period that the layout estimate aims
# at, another draw of the cells, and the stages and reference for the equivalence check
set overrides {}
set equiv     0
set aim       1
set seed      0
foreach word [lrange $argv 4 end] {
  if {$word eq "equiv"} {
    set equiv 1
  } elseif {[regexp {^aim=([0-9.]+)$} $word -> value]} {
    set aim $value
  } elseif {[regexp {^seed=([0-9]+)$} $word -> value]} {
    set seed $value
  } elseif {[string match *=* $word]} {
    lappend overrides $word
  } else {
    error "synth.tcl: unknown word $word"
  }
}
set platform  $env(FLOW_HOME)/platforms/asap7
set macros    {fakeregfile_128x64 fakeram7_2048x39}

# Units with a line of their own in units.txt
set units(kl_top)   {u_ingest u_hist u_frame_seq u_engine0.u_pass1 u_engine0.u_pass2 u_engine0
                     u_engine1.u_pass1 u_engine1.u_pass2 u_engine1 u_weather u_record u_regs}
set units(kl_xcorr) {u_seq u_monitor u_regs}
for {set lane 0} {$lane < 16} {incr lane} {
  lappend units(kl_xcorr) "g_lane\\\[$lane\\\].u_lane"
}

# File lists: sources, nested -f lists and -G overrides, paths from the repository root
proc read_file_list {path} {
  set channel [open $path]
  foreach word [regsub -all {(#|//)[^\n]*} [read $channel] ""] {
    if {[string match -G* $word]} {
      read_rtl -parameter [string range $word 2 end]
    } elseif {$word eq "-f"} {
      set nested 1
    } elseif {[info exists nested]} {
      unset nested
      read_file_list $word
    } else {
      read_rtl $word
    }
  }
  close $channel
}

# Slow corner, RVT; the macros come last because their Liberty files are in ns
foreach group {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz
               OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib
               SIMPLE_RVT_SS_nldm_211120.lib.gz} {
  read_liberty $platform/lib/NLDM/asap7sc7p5t_$group
}
foreach macro $macros {
  read_liberty $platform/lib/NLDM/$macro.lib
}

# The platform's barred cells, as layout bars them
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

read_lef $platform/lef/asap7_tech_1x_201209.lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach macro $macros {
  read_lef $platform/lef/$macro.lef
}

set_thread_count $threads

# Registers hold the value of the source, never its complement, for the equivalence check
set_design_rules -same_polarity
read_rtl -top $top
foreach override $overrides {
  read_rtl -parameter $override
}
read_file_list $file_list
read_sdc syn/kl_top.sdc

if {$aim != 1} {
  set_layout_estimate -figures [list aim $aim]
}

if {$equiv} {
  file delete -force $out_dir/stages
  synthesize -seed $seed -stages $out_dir/stages
  write_reference -findings $out_dir/ref_findings.txt $out_dir/ref.v
} else {
  synthesize -seed $seed
}

# Whole design
report_results > $out_dir/results.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_cell_usage > $out_dir/cells.txt
report_memories > $out_dir/memories.txt
report_check_types > $out_dir/design_rules.txt
report_checks -path_count 10 > $out_dir/paths.txt

# Worst endpoint of each unit of kl_top or kl_xcorr; an engine's own line leaves out its two passes
if {[info exists units($top)]} {
  set summary [open $out_dir/units.txt w]
  puts $summary [format "%-20s %9s %9s %10s  %s" unit endpoints failing slack endpoint]
  file delete $out_dir/unit_paths.txt
  foreach unit $units($top) {
    set cells [get_cells $unit.*]
    foreach pass {u_pass1 u_pass2} {
      if {[string match u_engine? $unit]} {
        set cells [delete_from_list $cells [get_cells $unit.$pass.*]]
      }
    }
    set worst 1e30
    set worst_pin ""
    set count 0
    set failing 0
    foreach pin [get_pins -of_objects $cells -filter "direction == input"] {
      set slack [get_property $pin slack_max]
      if {$slack < 1e29} {
        incr count
        if {$slack < 0} {
          incr failing
        }
        if {$slack < $worst} {
          set worst $slack
          set worst_pin [get_full_name $pin]
        }
      }
    }
    puts $summary [format "%-20s %9d %9d %10.1f  %s" [string map {\\ {}} $unit] $count $failing \
                     $worst $worst_pin]
    if {$count > 0} {
      report_checks -to [get_pins $worst_pin] >> $out_dir/unit_paths.txt
    }
  }
  close $summary
}
write_netlist $out_dir/$top.v
