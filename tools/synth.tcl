# ============================================================================
# synth.tcl  Slow-corner synthesis of the NPU with gatesyn
# ============================================================================
if {[llength $argv] != 3} {
  puts stderr "usage: gatesyn tools/synth.tcl OUTDIR FILELIST TOP"
  exit 2
}
lassign $argv out_dir file_list top

set repo_dir     [file dirname [file dirname [file normalize [info script]]]]
set sdc_file     [file join $repo_dir syn $top.sdc]
set macro_file   [file join $repo_dir syn asap7_macros.sv]
set macros       {fakeram7_256x256 fakeregfile_32x46}
set threads      8
set start_ms     [clock milliseconds]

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
# Standard cells first, because the first library sets the time unit (ps).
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

# Same barred cells as the platform's layout flow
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
# File list words: comments, +define+, +incdir+, -D, -I and source files.
proc read_file_list {path} {
  set words {}
  set channel [open $path r]
  foreach line [split [read $channel] "\n"] {
    regsub {//.*$} $line {} line
    regsub {#.*$}  $line {} line
    lappend words {*}[string trim $line]
  }
  close $channel

  set defines  {}
  set includes {}
  set sources  {}
  foreach word $words {
    if {[string match +define+* $word]} {
      lappend defines {*}[lrange [split $word +] 2 end]
    } elseif {[string match +incdir+* $word]} {
      lappend includes {*}[lrange [split $word +] 2 end]
    } elseif {[string match -D* $word]} {
      lappend defines [string range $word 2 end]
    } elseif {[string match -I* $word]} {
      lappend includes [string range $word 2 end]
    } elseif {[string index $word 0] eq "-" || [string index $word 0] eq "+"} {
      error "file list $path: unsupported word $word"
    } else {
      lappend sources $word
    }
  }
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
foreach macro $macros {
  lappend rtl_options -blackbox $macro
}
read_rtl {*}$rtl_options $macro_file {*}$sources

# ============================================================================
# Settings
# ============================================================================
# Logic is optimised across module borders, and the cells are then grouped
# back into their modules, so that area can be reported per unit.
set_keep_hierarchy -all -across

# Two flop arrays pass the default limit of 4,096 bits: the shadow operand
# tile of the array (8,192 bits, read whole every cycle) and the write queue
# of the DMA (4,368 bits, two write ports). Neither fits a one-port macro.
set_memory_limit 8192

set_design_rules -no_loops -same_polarity
set_reset_inputs i_rst_n
set_thread_count $threads

read_sdc $sdc_file

# ============================================================================
# Synthesis
# ============================================================================
# The inner stages guide the equivalence check of this netlist.
file mkdir $out_dir
synthesize -stages [file join $out_dir stages]

proc out {name} {
  global out_dir
  return [file join $out_dir $name]
}

# ============================================================================
# Netlist and tool reports
# ============================================================================
write_netlist [out $top.v]

report_results                                > [out results.rpt]
report_cell_usage                             > [out cells.rpt]
report_estimate -path_count 4                 > [out estimate.rpt]
report_checks -path_count 20                  > [out timing.rpt]
report_checks -path_count 1000000 -format end > [out endpoints.rpt]
report_check_types                            > [out design_rules.rpt]
report_memories                               > [out memories.rpt]
report_self_check                             > [out self_check.rpt]

set worst_slack [worst_slack]
set tns         [total_negative_slack]

# Latches
set latches [all_registers -level_sensitive -cells]
set channel [open [out latches.rpt] w]
puts $channel "latches [llength $latches]"
foreach cell $latches {
  puts $channel [get_full_name $cell]
}
close $channel

# ============================================================================
# Area per unit
# ============================================================================
# The cell report gives each module's own cells and its kept submodules.
# Areas are summed over the hierarchy, and macros are kept apart from the
# standard cells.
proc read_module_areas {path macros} {
  set own    [dict create]
  set macro  [dict create]
  set subs   [dict create]
  set module ""
  set in_subs 0
  set channel [open $path r]
  foreach line [split [read $channel] "\n"] {
    if {[regexp {^=== (.+) ===$} $line -> name]} {
      set module [expr {$name eq "design hierarchy" ? "" : $name}]
      set in_subs 0
      if {$module ne ""} {
        dict set own   $module 0.0
        dict set macro $module 0.0
        dict set subs  $module {}
      }
    } elseif {$module eq ""} {
      continue
    } elseif {[regexp {^\s+\d+\s+-\s+submodules$} $line]} {
      set in_subs 1
    } elseif {$in_subs && [regexp {^\s+(\d+)\s+-\s+(\S+)$} $line -> count sub]} {
      dict lappend subs $module $sub $count
    } elseif {[regexp {^\s+(\d+)\s+([0-9.]+)\s+(\S+)$} $line -> count area cell]} {
      set in_subs 0
      if {[lsearch -exact $macros $cell] >= 0} {
        dict set macro $module [expr {[dict get $macro $module] + $area}]
      }
    } elseif {[regexp {Chip area for module '\\?([^']+)': ([0-9.]+)} $line -> name area]} {
      dict set own $name $area
    } elseif {[string trim $line] eq ""} {
      set in_subs 0
    }
  }
  close $channel
  if {[dict size $own] == 0} {
    error "no module found in $path"
  }
  return [list $own $macro $subs]
}

# Cell and macro area of one place of a module, with all below it
proc hier_area {module} {
  global module_own module_macro module_subs
  set cells  [dict get $module_own $module]
  set macros [dict get $module_macro $module]
  foreach {sub count} [dict get $module_subs $module] {
    lassign [hier_area $sub] sub_cells sub_macros
    set cells  [expr {$cells + $count * $sub_cells}]
    set macros [expr {$macros + $count * $sub_macros}]
  }
  return [list $cells $macros]
}

# Places of a module in the design
proc module_places {module} {
  global module_subs top
  if {$module eq $top} {
    return 1
  }
  set places 0
  dict for {parent entries} $module_subs {
    foreach {sub count} $entries {
      if {$sub eq $module} {
        incr places [expr {$count * [module_places $parent]}]
      }
    }
  }
  return $places
}

# A module and the variants that the build made of it
proc module_variants {name} {
  global module_own
  set found {}
  foreach module [dict keys $module_own] {
    if {$module eq $name || [string match "${name}\$*" $module] ||
        [string match "${name}__*" $module]} {
      lappend found $module
    }
  }
  return $found
}

lassign [read_module_areas [out cells.rpt] $macros] module_own module_macro module_subs

# Unit, instance, module
set unit_rows {
  cmd    u_cmd                   cpr_cmd
  csr    u_csr                   cpr_csr
  dma    u_dma                   cpr_dma
  gbuf   u_gbuf                  cpr_gbuf
  core   g_core[*].u_core        cpr_core
  mpa    g_core[*].u_core.u_mpa  cpr_mpa
  array  g_core[*].u_core.u_mpa.u_array  cpr_mpa_array
  stat   g_core[*].u_core.u_mpa.u_stat   cpr_mpa_stat
  seq    g_core[*].u_core.u_mpa.u_seq    cpr_mpa_seq
  fetch  g_core[*].u_core.u_mpa.u_fetch  cpr_mpa_fetch
  stream g_core[*].u_core.u_mpa.u_stream cpr_mpa_stream
  issue  g_core[*].u_core.u_mpa.u_issue  cpr_mpa_issue
  acc    g_core[*].u_core.u_acc  cpr_acc
  ppa    g_core[*].u_core.u_ppa  cpr_ppa
  red    u_red                   cpr_red
  lut    u_lut                   cpr_lut
  tmu    u_tmu                   cpr_tmu
}

# Units counted by the specification's area share of the MAC arrays and
# accumulators: the multiply arrays with their adder trees and the stationary
# operand registers that feed them, and the accumulators. The narrow figure
# leaves out the stationary registers.
set mac_units    {array stat acc}
set narrow_units {array acc}
set table_units  {lut red}

lassign [hier_area $top] total_cells total_macros
set total_std [expr {$total_cells - $total_macros}]

set row_format "%-6s %-31s %-14s %6s %13s %13s %7s"
set channel [open [out units.rpt] w]
puts $channel [format $row_format unit instance module places std_cell_um2 macro_um2 std_pct]
set unit_std [dict create]
foreach {unit instance name} $unit_rows {
  set places 0
  set cells  0.0
  set macro_area 0.0
  foreach module [module_variants $name] {
    set module_count [module_places $module]
    lassign [hier_area $module] module_cells module_macros
    incr places $module_count
    set cells      [expr {$cells + $module_count * $module_cells}]
    set macro_area [expr {$macro_area + $module_count * $module_macros}]
  }
  if {$places == 0} {
    error "unit $unit: module $name not found in the cell report"
  }
  set std [expr {$cells - $macro_area}]
  dict set unit_std $unit $std
  puts $channel [format $row_format $unit $instance $name $places \
    [format %.1f $std] [format %.1f $macro_area] \
    [format %.2f [expr {100.0 * $std / $total_std}]]]
}
set glue_std [expr {[dict get $module_own $top] - [dict get $module_macro $top]}]
puts $channel [format $row_format top - $top 1 [format %.1f $glue_std] \
  [format %.1f [dict get $module_macro $top]] \
  [format %.2f [expr {100.0 * $glue_std / $total_std}]]]
puts $channel [format $row_format total - - - [format %.1f $total_std] \
  [format %.1f $total_macros] 100.00]
puts $channel ""

proc unit_sum {units} {
  global unit_std
  set sum 0.0
  foreach unit $units {
    set sum [expr {$sum + [dict get $unit_std $unit]}]
  }
  return $sum
}
set mac_std      [unit_sum $mac_units]
set narrow_std   [unit_sum $narrow_units]
set mac_share    [expr {100.0 * $mac_std / $total_std}]
set narrow_share [expr {100.0 * $narrow_std / $total_std}]
set table_std    [unit_sum $table_units]
set table_share  [expr {100.0 * $table_std / $total_std}]
set share_format "share %-7s %-16s %13.1f %7.2f"
puts $channel "=== area share"
puts $channel [format "%-13s %-16s %13s %7s" figure units std_cell_um2 std_pct]
puts $channel [format $share_format mac [join $mac_units +] $mac_std $mac_share]
puts $channel [format $share_format narrow [join $narrow_units +] $narrow_std $narrow_share]
puts $channel [format $share_format table [join $table_units +] $table_std $table_share]
close $channel

# ============================================================================
# Failing paths by unit
# ============================================================================
# Endpoints are grouped by start and end register (bits merged), each group
# named by its units. The worst path of each of the first groups is printed
# in full.
set path_groups_shown 10

proc unit_of {name} {
  set parts [split $name /]
  if {[llength $parts] == 1} {
    return port
  }
  if {[string match g_core* [lindex $parts 0]] && [llength $parts] > 2} {
    return [join [lrange $parts 0 1] /]
  }
  return [lindex $parts 0]
}

proc register_of {name} {
  set dollar [string first \$ $name]
  if {$dollar >= 0} {
    set name [string range $name 0 [expr {$dollar - 1}]]
  } elseif {[string first / $name] >= 0} {
    set name [file dirname $name]
  }
  regsub -all {\[\d+\]} $name {[*]} name
  return $name
}

set groups    [dict create]
set end_units [dict create]
set failing   0
set channel [open [out endpoints.rpt] r]
foreach line [split [read $channel] "\n"] {
  if {![regexp {^Endpoint (\S+), slack (\S+)(?:, from (\S+))?} $line -> end slack start]} {
    continue
  }
  if {$slack >= 0} {
    continue
  }
  incr failing
  if {$start eq ""} {
    set start -
  }
  set key [list [register_of $start] [register_of $end]]
  if {![dict exists $groups $key] || $slack < [lindex [dict get $groups $key] 0]} {
    set count [expr {[dict exists $groups $key] ? [lindex [dict get $groups $key] 2] : 0}]
    dict set groups $key [list $slack $end $count]
  }
  dict set groups $key [lreplace [dict get $groups $key] 2 2 \
    [expr {[lindex [dict get $groups $key] 2] + 1}]]
  set unit [unit_of [register_of $end]]
  if {![dict exists $end_units $unit]} {
    dict set end_units $unit [list $slack 0]
  }
  lassign [dict get $end_units $unit] unit_worst unit_count
  dict set end_units $unit [list [expr {min($unit_worst, $slack)}] [incr unit_count]]
}
close $channel

set ranked {}
dict for {key value} $groups {
  lappend ranked [list [lindex $value 0] [lindex $value 2] [lindex $value 1] {*}$key]
}
set ranked [lsort -real -index 0 $ranked]

set channel [open [out paths.rpt] w]
puts $channel "failing endpoints $failing"
puts $channel ""
puts $channel [format "%-28s %10s %9s" end_unit worst_ps endpoints]
foreach item [lsort -real -index 1 [lmap {unit value} $end_units {list $unit {*}$value}]] {
  lassign $item unit unit_worst unit_count
  puts $channel [format "%-28s %10.1f %9d" $unit $unit_worst $unit_count]
}
puts $channel ""
puts $channel [format "%4s %10s %9s  %s" rank worst_ps endpoints "start register -> end register"]
set rank 0
foreach item $ranked {
  lassign $item slack count end start_register end_register
  puts $channel [format "%4d %10.1f %9d  %s -> %s" [incr rank] $slack $count \
    $start_register $end_register]
}
close $channel

set rank 0
foreach item [lrange $ranked 0 [expr {$path_groups_shown - 1}]] {
  lassign $item slack count end start_register end_register
  set channel [open [out paths.rpt] a]
  puts $channel ""
  puts $channel "=== path group [incr rank]: [unit_of $start_register] -> [unit_of $end_register]"
  close $channel
  report_checks -to [get_pins $end] >> [out paths.rpt]
}

# ============================================================================
# Summary
# ============================================================================
set elapsed [expr {([clock milliseconds] - $start_ms) / 1000.0}]
set channel [open [out summary.rpt] w]
puts $channel [format "%-34s %s" top $top]
puts $channel [format "%-34s %s" "file list" $file_list]
puts $channel [format "%-34s %s" "defines" [expr {[llength $defines] ? $defines : "-"}]]
puts $channel [format "%-34s %.0f" "clock period ps" \
  [get_property [lindex [all_clocks] 0] period]]
set macro_cells [get_cells -filter "is_macro == true" *]
set flops [expr {[llength [all_registers -edge_triggered -cells]] - [llength $macro_cells]}]
puts $channel [format "%-34s %d" "cells" [llength [get_cells *]]]
puts $channel [format "%-34s %d" "macros" [llength $macro_cells]]
puts $channel [format "%-34s %d" "flip-flops" $flops]
puts $channel [format "%-34s %.1f" "standard-cell area um2" $total_std]
puts $channel [format "%-34s %.1f" "macro area um2" $total_macros]
puts $channel [format "%-34s %.2f" "share array+stat+acc %" $mac_share]
puts $channel [format "%-34s %.2f" "share array+acc %" $narrow_share]
puts $channel [format "%-34s %.2f" "share lut+red %" $table_share]
puts $channel [format "%-34s %.1f" "worst slack ps (report_checks)" $worst_slack]
puts $channel [format "%-34s %.1f" "total negative slack ps" $tns]
puts $channel [format "%-34s %d" "failing endpoints" $failing]
puts $channel [format "%-34s %d" "latches" [llength $latches]]
puts $channel [format "%-34s %.0f" "wall time s" $elapsed]
close $channel

if {[llength $latches] > 0} {
  puts stderr "synthesis: [llength $latches] latches, see [out latches.rpt]"
  exit 1
}
