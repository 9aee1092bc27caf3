# RAM macro at the right edge of the core, centred, with its pin edge facing the cells

set block [ord::get_db_block]
set core [$block getCoreArea]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { ![$master isBlock] } {
    continue
  }

  # The pins sit on the macro's left edge as the LEF draws it (R0)
  set width [ord::dbu_to_microns [$master getWidth]]
  set height [ord::dbu_to_microns [$master getHeight]]
  set x [expr { [ord::dbu_to_microns [$core xMax]] - $width }]
  set y [expr { ([ord::dbu_to_microns [$core yMin]] + [ord::dbu_to_microns [$core yMax]] - $height) / 2 }]
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation R0

  # A fixed macro gets no halo from the macro placer, so we keep the cells off it here. The
  # blockage is soft, because the row-end and tap cells placed before it must stay under it.
  set box [$inst getBBox]
  set halo [odb::dbBlockage_create $block \
    [expr { [$box xMin] - [ord::microns_to_dbu $halo_x] }] \
    [expr { [$box yMin] - [ord::microns_to_dbu $halo_y] }] \
    [$box xMax] \
    [expr { [$box yMax] + [ord::microns_to_dbu $halo_y] }] $inst]
  $halo setSoft
}
