# one layout takes at most 40,000 cells, so a larger unit must be split first
set unit_cells [llength [get_cells *]]
if {$unit_cells > 40000} {
  error "$::env(DESIGN_NICKNAME) has $unit_cells cells, more than the 40,000 of one layout"
}
