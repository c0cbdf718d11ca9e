# hold repair again on the global routes, with a higher buffer cap; the port
# inputs of a wide unit use up the default cap of the flow's own pass before
# the paths into the macros are reached
set_propagated_clock [all_clocks]

# two rounds, as routing the new buffers around congestion takes back some
# of the margin of the first; the repair runs inside the incremental session
# so that every net it changes is routed again
foreach round {1 2} {
  log_cmd estimate_parasitics -global_routing
  log_cmd global_route -start_incremental
  log_cmd repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) \
    -max_buffer_percent $::env(HVF_HOLD_BUFFERS) -verbose
  log_cmd detailed_placement
  log_cmd global_route -end_incremental \
    -congestion_report_file $::env(REPORTS_DIR)/congestion_post_hold_$round.rpt
}

check_placement -verbose
log_cmd estimate_parasitics -global_routing
report_worst_slack -min -digits 2
report_worst_slack -max -digits 2
write_guides $::env(RESULTS_DIR)/route.guide
