// Top-level testbench classes

`timescale 1ns / 1ps

package plk_tb_pkg;
  import plk_model_pkg::*;

  `include "plk_defs.vh"
  `include "plk_regs.vh"

  // Register events of the reference model
  localparam int PLK_EV_SHADOW = 0;
  localparam int PLK_EV_COMMIT = 1;
  localparam int PLK_EV_CH_ENABLE = 2;
  localparam int PLK_EV_CTRL = 3;
  localparam int PLK_EV_COEF = 4;
  localparam int PLK_EV_SWAP = 5;
  localparam int PLK_EV_THRESH = 6;

  // Block counters of the reference model
  localparam int PLK_CNT_CONFIRM = 0;
  localparam int PLK_CNT_DROP = 1;
  localparam int PLK_CNT_DUPLICATE = 2;
  localparam int PLK_CNT_RING_TRUNC = 3;
  localparam int PLK_CNT_RECORD = 4;
  localparam int PLK_CNT_OVERRUN = 5;
  localparam int PLK_CNT_COMMIT = 6;
  localparam int PLK_CNT_ABORT = 7;

  `include "plk_tb_cfg.svh"
  `include "plk_apb_driver.svh"
  `include "plk_in_driver.svh"
  `include "plk_record.svh"
  `include "plk_out_monitor.svh"
  `include "plk_scoreboard.svh"
  `include "plk_reg_model.svh"
  `include "plk_env.svh"
  `include "plk_sequences.svh"
  `include "plk_tests.svh"
  `include "plk_tests_acq.svh"
  `include "plk_tests_corner.svh"
  `include "plk_tests_load.svh"
  `include "plk_tests_reconfig.svh"
  `include "plk_tests_chain.svh"
  `include "plk_tests_ingest.svh"
  `include "plk_tests_release.svh"

  // Pick the test named by +test=
  task automatic run_test(plk_env env);
    plk_test test;
    case (env.cfg.test_name)
      "regs": begin
        plk_regs_test item = new(env);
        test = item;
      end
      "reset": begin
        plk_reset_test item = new(env);
        test = item;
      end
      "reset_traffic": begin
        plk_reset_traffic_test item = new(env);
        test = item;
      end
      "burst": begin
        plk_burst_test item = new(env);
        test = item;
      end
      "commit": begin
        plk_commit_test item = new(env);
        test = item;
      end
      "review_readout", "review_early", "review_swaps", "review_overrun", "review_loads": begin
        plk_review_test item = new(env, env.cfg.test_name);
        test = item;
      end
      "matrix": begin
        plk_matrix_test item = new(env);
        test = item;
      end
      "counters": begin
        plk_counters_test item = new(env);
        test = item;
      end
      "full": begin
        plk_full_test item = new(env);
        test = item;
      end
      "meet": begin
        plk_meet_test item = new(env);
        test = item;
      end
      "swaps": begin
        plk_swaps_test item = new(env);
        test = item;
      end
      "disable": begin
        plk_disable_test item = new(env);
        test = item;
      end
      "reset_random": begin
        plk_reset_random_test item = new(env);
        test = item;
      end
      "ring_trunc": begin
        plk_ring_trunc_test item = new(env);
        test = item;
      end
      "flood": begin
        plk_flood_test item = new(env);
        test = item;
      end
      "chain_corners": begin
        plk_chain_corners_test item = new(env);
        test = item;
      end
      "capacity", "capacity_aligned": begin
        plk_capacity_test item = new(env, env.cfg.test_name);
        test = item;
      end
      "reconfig", "reconfig_quiet": begin
        plk_reconfig_test item = new(env, env.cfg.test_name);
        test = item;
      end
      "reconfig_compare": begin
        plk_reconfig_compare_test item = new(env);
        test = item;
      end
      "acq_edge": begin
        plk_acq_edge_test item = new(env);
        test = item;
      end
      "acq_lone_chirp": begin
        plk_acq_lone_chirp_test item = new(env);
        test = item;
      end
      "acq_after_noise": begin
        plk_acq_after_noise_test item = new(env);
        test = item;
      end
      "acq_split_phase": begin
        plk_acq_split_phase_test item = new(env);
        test = item;
      end
      "acq_pairs": begin
        plk_acq_pairs_test item = new(env);
        test = item;
      end
      "acq_pairs_alias": begin
        plk_acq_pairs_alias_test item = new(env);
        test = item;
      end
      "acq_pair_image": begin
        plk_acq_pair_image_test item = new(env);
        test = item;
      end
      "acq_lone_random": begin
        plk_acq_lone_random_test item = new(env);
        test = item;
      end
      "acq_late_phase": begin
        plk_acq_late_phase_test item = new(env);
        test = item;
      end
      "acq_late_phase_wide": begin
        plk_acq_late_phase_wide_test item = new(env);
        test = item;
      end
      "held_disable": begin
        plk_held_disable_test item = new(env);
        test = item;
      end
      "neighbour_disable": begin
        plk_neighbour_disable_test item = new(env);
        test = item;
      end
      "neighbour_full": begin
        plk_neighbour_full_test item = new(env);
        test = item;
      end
      default: begin
        $display("unknown test %s", env.cfg.test_name);
        $display("0 passed, 1 failed");
        return;
      end
    endcase
    test.run();
  endtask
endpackage
