# tap and end cap cells as the platform's own script places them, with rows narrower than six
# micrometres left out: a sliver of row between the halos of two macros that sit a few micrometres
# apart gets no M5 power strap (5.4 um pitch), and the power grid then stops (PDN-0179)
tapcell \
  -distance 25 \
  -tapcell_master "$::env(TAP_CELL_NAME)" \
  -endcap_master "$::env(TAP_CELL_NAME)" \
  -halo_width_x $::env(MACRO_ROWS_HALO_X) \
  -halo_width_y $::env(MACRO_ROWS_HALO_Y) \
  -row_min_width 6
