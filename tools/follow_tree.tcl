# laypnr hook after the floorplan (POST_FLOORPLAN_TCL)
# The ports' virtual clock takes the latency of the clock tree at every later step. The setting
# is kept in the database, so one call here covers the whole run.
align_virtual_clocks -follow
