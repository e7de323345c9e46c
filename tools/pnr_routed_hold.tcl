# Flow hook after detailed routing of a layout with kept modules
# Every kept module has a clock subtree of its own behind its clock port, and on the one-stage detector
# top detailed routing moved their arrivals far enough to take hold at BC from the repaired margin down
# to 13 ps (40 ps margin) and 6 ps (60 ps margin). So hold and setup are repaired once more on
# extracted parasitics, to the same margin, with the flow's own routing options.
repair_routed_timing -hold_margin $::env(PNR_ROUTED_HOLD_MARGIN) \
  -extract_args [list -ext_model_file $::env(RCX_RULES)] -route_args $::all_args
