# the assembled block: each unit's routed netlist and parasitics under the
# structural top, with no wires between the units
read_lef $::env(TECH_LEF)
read_lef $::env(SC_LEF)
foreach lef $::env(ADDITIONAL_LEFS) {
  read_lef $lef
}
define_corners {*}$::env(CORNERS)
foreach corner $::env(CORNERS) {
  foreach lib $::env(${corner}_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
}

foreach unit $::env(BLOCK_UNITS) {
  read_verilog $::env(BLOCK_UNIT_HOME)/$unit/flow/results/asap7/$unit/base/6_final.v
}
read_verilog $::env(BLOCK_NETLIST)
link_design -hier $::env(DESIGN_NAME)

# every instance of the top is a unit with a layout or a library cell
foreach instance [get_cells *] {
  set ref [get_property $instance ref_name]
  if {$ref ni $::env(BLOCK_UNITS) && [get_lib_cells -quiet */$ref] eq ""} {
    error "[get_full_name $instance] ($ref) has no layout"
  }
}

read_sdc $::env(SDC_FILE)
unset_path_exceptions -from [get_ports rst_n]
set_propagated_clock [all_clocks]

# one extraction per unit, the same at both corners
foreach instance [get_cells *] {
  set unit [get_property $instance ref_name]
  if {$unit in $::env(BLOCK_UNITS)} {
    read_spef -path [get_full_name $instance] \
      $::env(BLOCK_UNIT_HOME)/$unit/flow/results/asap7/$unit/base/6_final.spef
  }
}

set report [open $::env(REPORTS_DIR)/block_corners.rpt w]
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set worst ""
    foreach path [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1] {
      set slack [get_property $path slack]
      if {$worst eq "" || $slack < $worst} {
        set worst $slack
      }
    }
    puts $report "$check $corner $worst"
  }
}
close $report

report_checks -path_delay max -corner WC -group_path_count 5 -format full_clock_expanded \
  > $::env(REPORTS_DIR)/block_setup.rpt
report_checks -path_delay min -corner BC -group_path_count 5 -format full_clock_expanded \
  > $::env(REPORTS_DIR)/block_hold.rpt
