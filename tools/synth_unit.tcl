# ============================================================================
# synth_unit.tcl  Synthesis of one module for the equivalence check
# ============================================================================
# Same libraries, barred cells, constraints and design rules as synth.tcl,
# with the inner stages written for eqcheck, and the area per module and
# the worst paths for unit studies. Words after TOP are parameters of the
# top module (NAME=VALUE) or modules kept as black boxes (NAME). Boxes are
# named by their parameters, as gatesyn ref --boxes-by-parameters names them.
if {[llength $argv] < 3} {
  puts stderr "usage: gatesyn tools/synth_unit.tcl OUTDIR FILELIST TOP \[NAME=VALUE | BOX ..\]"
  exit 2
}
set out_dir    [lindex $argv 0]
set file_list  [lindex $argv 1]
set top        [lindex $argv 2]
set parameters {}
set boxes      {}
foreach word [lrange $argv 3 end] {
  if {[string first = $word] > 0} {
    lappend parameters $word
  } else {
    lappend boxes $word
  }
}

set repo_dir   [file dirname [file dirname [file normalize [info script]]]]
set sdc_file   [file join $repo_dir syn cpr_npu.sdc]
set macro_file [file join $repo_dir syn asap7_macros.sv]
set macros     {fakeram7_256x256 fakeregfile_32x46}
set threads    2
set start_ms   [clock milliseconds]

# Modules whose equal registers stay apart
# The requantizer's shift base and the V append's place register have bits
# that equal a neighbour once loaded, and the V append's shift registers have
# bits that are zero once loaded. None has a reset. Joined or taken for
# constants, they lose power-up states that the RTL shows at its outputs, so
# the claim from reset cannot hold. Keeping them adds one and five flops.
set kept_register_tops {cpr_ppa_requant cpr_tmu_rmw}

if {![info exists env(FLOW_HOME)]} {
  puts stderr "FLOW_HOME is not set"
  exit 2
}
set platform_dir [file join $env(FLOW_HOME) platforms asap7]
set lib_dir      [file join $platform_dir lib NLDM]
set lef_dir      [file join $platform_dir lef]

# ============================================================================
# Libraries
# ============================================================================
set cell_libs [list \
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz]

foreach lib $cell_libs {
  read_liberty [file join $lib_dir $lib]
}
foreach macro $macros {
  read_liberty [file join $lib_dir $macro.lib]
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

read_lef [file join $lef_dir asap7_tech_1x_201209.lef]
read_lef [file join $lef_dir asap7sc7p5t_28_R_1x_220121a.lef]
foreach macro $macros {
  read_lef [file join $lef_dir $macro.lef]
}
flow_source [file join $platform_dir setRC.tcl]

# ============================================================================
# Sources
# ============================================================================
proc read_file_list {path} {
  set defines  {}
  set includes {}
  set sources  {}
  set channel [open $path r]
  foreach line [split [read $channel] "\n"] {
    regsub {//.*$} $line {} line
    foreach word [string trim $line] {
      if {[string match +define+* $word]} {
        lappend defines {*}[lrange [split $word +] 2 end]
      } elseif {[string match +incdir+* $word]} {
        lappend includes {*}[lrange [split $word +] 2 end]
      } elseif {[string index $word 0] in {- +}} {
        error "file list $path: unsupported word $word"
      } else {
        lappend sources $word
      }
    }
  }
  close $channel
  return [list [lsearch -all -inline -not $defines {}] $includes $sources]
}

lassign [read_file_list $file_list] defines includes sources
if {[llength $sources] == 0} {
  error "file list $file_list names no source"
}

set rtl_options [list -top $top]
foreach define $defines {
  lappend rtl_options -define $define
}
foreach include $includes {
  lappend rtl_options -include $include
}
foreach parameter $parameters {
  lappend rtl_options -parameter $parameter
}
foreach macro $macros {
  lappend rtl_options -blackbox $macro
}
foreach box $boxes {
  lappend rtl_options -blackbox $box
}
if {[llength $boxes] > 0} {
  lappend rtl_options -boxes_by_parameters
}
read_rtl {*}$rtl_options $macro_file {*}$sources

# ============================================================================
# Settings and synthesis
# ============================================================================
if {$top in $kept_register_tops} {
  set_keep_registers
}
set_keep_hierarchy -all -across
set_memory_limit 8192
set_design_rules -no_loops -same_polarity
set_reset_inputs i_rst_n
set_thread_count $threads
read_sdc $sdc_file

file mkdir $out_dir
synthesize -stages [file join $out_dir stages]

# ============================================================================
# Netlist and summary
# ============================================================================
write_netlist [file join $out_dir $top.v]
report_results              > [file join $out_dir results.rpt]
report_cell_usage           > [file join $out_dir cells.rpt]
report_checks -path_count 20 > [file join $out_dir timing.rpt]

set macro_cells [get_cells -filter "is_macro == true" *]
set channel [open [file join $out_dir summary.rpt] w]
puts $channel [format "%-20s %s" top $top]
puts $channel [format "%-20s %s" parameters [expr {[llength $parameters] ? $parameters : "-"}]]
puts $channel [format "%-20s %s" boxes [expr {[llength $boxes] ? $boxes : "-"}]]
puts $channel [format "%-20s %d" cells [llength [get_cells *]]]
puts $channel [format "%-20s %d" macros [llength $macro_cells]]
puts $channel [format "%-20s %.1f" "worst slack ps" [worst_slack]]
puts $channel [format "%-20s %.0f" "wall time s" [expr {([clock milliseconds] - $start_ms) / 1000.0}]]
close $channel
