# Rows kept clear of the macro halos (the kit has no tap or end cap cells)

lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
cut_rows -halo_width_x $halo_x -halo_width_y $halo_y
