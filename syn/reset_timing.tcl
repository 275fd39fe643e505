# placement has buffered the reset net by now, so its recovery and removal are timed from here on,
# except where rst_ni still enters the reset synchronizer
if {$::env(DESIGN_NAME) ni {pnj_lpm pnj_rst_sync}} {
  unset_path_exceptions -from [get_ports rst_ni]
}
