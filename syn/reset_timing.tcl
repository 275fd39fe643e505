# placement has buffered the reset net by now, so its recovery and removal are timed from here on,
# except where rst_ni still enters the reset synchronizer, and in a RAM tile, which has no reset
if {$::env(DESIGN_NAME) ni {pnj_lpm pnj_rst_sync} && [llength [get_ports -quiet rst_ni]] > 0} {
  unset_path_exceptions -from [get_ports rst_ni]
}
