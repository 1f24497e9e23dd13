# Rows round the macros

# The platform has no tap cells, so only the rows are cut. They end a halo
# away from each macro to leave its pins free for routing.
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
cut_rows -halo_width_x $halo_x -halo_width_y $halo_y
