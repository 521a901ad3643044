# ==============================================================================
# ARGUMENTS
# ==============================================================================
# Words are key=value. Every key but stages and keep must be given, so that a
# missing setting stops the run instead of falling back to a default. stages
# names a folder for the inner stages that guide the equivalence checker. keep
# lists modules, parted by commas, whose ports stay as written, and then the
# netlist keeps its hierarchy, so that a testbench can read those ports.
array set setting {top {} list {} sdc {} reset {} out {} threads {} stages - keep -}

foreach word $argv {
  if {![regexp {^([a-z]+)=(.+)$} $word -> key value] || ![info exists setting($key)]} {
    error "cannot read argument '$word'"
  }
  set setting($key) $value
}
foreach key [lsort [array names setting]] {
  if {$setting($key) eq {}} {
    error "argument $key= is missing"
  }
}

set out $setting(out)
file mkdir $out/units

# ==============================================================================
# LIBRARIES
# ==============================================================================
# Slow corner only. The standard cells are read first, because the first
# library sets the time unit, and every SRAM macro that the RAM wrappers can
# select is read after them.
if {![info exists env(PDK_ROOT)]} {
  error "PDK_ROOT is not set"
}
set kit $env(PDK_ROOT)/ihp-sg13g2/libs.ref
set macro_libs [lsort [glob -nocomplain $kit/sg13g2_sram/lib/RM_IHPSG13_*_bm_bist_slow_1p08V_125C.lib]]
if {[llength $macro_libs] == 0} {
  error "no SRAM macro libraries in $kit/sg13g2_sram/lib"
}

read_liberty $kit/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
foreach lib $macro_libs {
  read_liberty $lib
}
read_lef -tech $kit/sg13g2_stdcell/lef/sg13g2_tech.lef

# Same cells as the layout flow leaves out. The clock gate cell is not in the
# list, because the clock gate wrapper instantiates it by name.
set_dont_use {sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2}

# ==============================================================================
# DESIGN
# ==============================================================================
set sources {}
set list_file [open $setting(list)]
foreach line [split [read $list_file] \n] {
  set line [string trim $line]
  if {$line ne {} && ![string match #* $line] && ![string match //* $line]} {
    lappend sources $line
  }
}
close $list_file

set_thread_count $setting(threads)
set_design_rules -same_polarity
set_reset_inputs $setting(reset)

# Logic is optimised across module borders and the cells are grouped back into
# their modules afterwards, so the figures per unit come from the same netlist.
if {$setting(keep) eq "-"} {
  set_keep_hierarchy -all -across
} else {
  set_keep_hierarchy -in_place {*}[split $setting(keep) ,]
}

read_rtl -top $setting(top) -define SYNTHESIS {*}$sources
link_design $setting(top)
read_sdc $setting(sdc)

if {$setting(stages) eq "-"} {
  synthesize
} else {
  synthesize -stages $setting(stages)
}
if {$setting(keep) eq "-"} {
  write_netlist -flat -paths $out/$setting(top).v
} else {
  write_netlist $out/$setting(top).v
}
write_register_record -declared $out/register_bits.tsv

# ==============================================================================
# WHOLE DESIGN
# ==============================================================================
report_results > $out/results.rpt
report_cell_usage -flat > $out/cells.rpt
report_estimate -path_count 4 > $out/estimate.rpt
report_checks -path_count 20 > $out/paths.rpt
report_checks -group_count 1000000 -format end > $out/endpoints.rpt

# ==============================================================================
# UNITS
# ==============================================================================
# A unit is an instance of the top. Cells of the top itself, among them those
# that the optimisation moved onto the unit borders, are counted under "-".
set macros {}
foreach cell [get_cells -filter {is_macro == 1}] {
  dict set macros [get_full_name $cell] 1
}
set flops {}
foreach cell [all_registers -cells -edge_triggered] {
  if {![dict exists $macros [get_full_name $cell]]} {
    dict set flops [get_full_name $cell] 1
  }
}
set latches {}
foreach cell [all_registers -cells -level_sensitive] {
  dict set latches [get_full_name $cell] 1
}

foreach cell [get_cells *] {
  set name [get_full_name $cell]
  set slash [string first / $name]
  set unit [expr {$slash > 0 ? [string range $name 0 [expr {$slash - 1}]] : "-"}]
  if {![info exists unit_cells($unit)]} {
    set unit_cells($unit) 0
    set unit_area($unit) 0.0
    set unit_flops($unit) 0
    set unit_latches($unit) 0
    set unit_macros($unit) 0
    set unit_ends($unit) {}
  }
  incr unit_cells($unit)
  set unit_area($unit) [expr {$unit_area($unit) + [get_property $cell area]}]
  if {[dict exists $flops $name]} {
    incr unit_flops($unit)
    lappend unit_ends($unit) $cell
  }
  if {[dict exists $latches $name]} {
    incr unit_latches($unit)
    lappend unit_ends($unit) $cell
  }
  if {[dict exists $macros $name]} {
    incr unit_macros($unit)
    lappend unit_ends($unit) $cell
  }
  # The enable of a clock gate cell is a timing endpoint too, also in a unit
  # that holds nothing but the gate.
  if {[string match "sg13g2_lgcp*" [get_property $cell ref_name]]} {
    lappend unit_ends($unit) $cell
  }
}

set table [open $out/units.tsv w]
puts $table "# unit\tcells\tarea\tflops\tlatches\tmacros"
foreach unit [lsort [array names unit_cells]] {
  puts $table [format "%s\t%d\t%.1f\t%d\t%d\t%d" $unit $unit_cells($unit) $unit_area($unit) \
                 $unit_flops($unit) $unit_latches($unit) $unit_macros($unit)]
  if {[llength $unit_ends($unit)] > 0} {
    report_checks -path_count 5 -to $unit_ends($unit) > $out/units/$unit.rpt
  }
}
puts $table [format "total\t%d\t-\t%d\t%d\t%d" [llength [get_cells *]] \
               [dict size $flops] [dict size $latches] [dict size $macros]]
close $table

report_checks -path_count 5 -to [all_outputs] > $out/units/ports.rpt
