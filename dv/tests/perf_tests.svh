// performance, bound and memory error tests, and requests that meet on one resource

`include "t_perf_common.svh"
`include "t_filter_credit.svh"
`include "t_perf.svh"
`include "t_insert.svh"
`include "t_kick_bound.svh"
`include "t_ecc.svh"
`include "t_saturation.svh"
`include "t_eq4_bound.svh"
`include "t_fmt_check.svh"
`include "t_latency.svh"
`include "t_follower.svh"
`include "t_idx_repair.svh"
`include "t_same_route.svh"
`include "t_ecc_status.svh"
`include "t_backpressure.svh"
`include "t_reg_race.svh"
`include "t_walk_ecc.svh"
`include "t_reloc_ecc.svh"
`include "t_parity_meet.svh"
`include "t_write_share.svh"
`include "t_reset_meet.svh"
`include "t_cover_ecc.svh"
`include "t_probe_pool.svh"
`include "t_full_churn.svh"
`include "t_positive_ports.svh"
`include "t_latency_reset.svh"

task automatic run_extra_test(input string name, output bit found);
  found = 1;
  case (name)
    "t_insert_fail": t_insert_fail();
    "t_kick_bound": t_kick_bound();
    "t_ecc_double": t_ecc_double();
    "t_parity": t_parity();
    "t_eq4_bound": t_eq4_bound();
`ifndef JL_TB_COVERAGE_TESTS
    "t_fmt_check": t_fmt_check();
    "t_perf_lookup": t_perf_lookup();
    "t_perf_update": t_perf_update();
    "t_insert_rate": t_insert_rate();
    "t_saturation": t_saturation();
    "t_latency": t_latency();
    "t_follower": t_follower();
    "t_idx_repair": t_idx_repair();
    "t_same_route": t_same_route();
    "t_ecc_status": t_ecc_status();
    "t_backpressure": t_backpressure();
    "t_reg_race": t_reg_race();
    "t_walk_ecc": t_walk_ecc();
    "t_reloc_ecc": t_reloc_ecc();
    "t_parity_meet": t_parity_meet();
    "t_write_share": t_write_share();
    "t_reset_meet": t_reset_meet();
    "t_cover_ecc": t_cover_ecc();
    "t_probe_pool": t_probe_pool();
    "t_full_churn": t_full_churn();
    "t_filter_credit": t_filter_credit();
    "t_positive_ports": t_positive_ports();
    "t_release_mix": t_release_mix();
    "t_latency_reset": t_latency_reset();
`endif
    default: found = 0;
  endcase
endtask
