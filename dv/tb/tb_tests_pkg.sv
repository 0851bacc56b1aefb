package tb_tests_pkg;
  import tj_pkg::*;
  import tj_dv_pkg::*;
  import tj_solver_pkg::*;
  import tb_sram_pkg::*;
  import tb_cfg_pkg::*;
  import tb_env_pkg::*;
  import tb_link_pkg::*;

`include "tb_test_base.svh"
`include "tb_tests_fuse.svh"
`include "tb_tests_flow.svh"
`include "tb_tests_review.svh"
`include "tb_tests_timing.svh"
`include "tb_tests_regs.svh"
`include "tb_tests_chain.svh"
`include "tb_tests_length.svh"
`include "tb_tests_enable.svh"
`include "tb_tests_sched.svh"
`include "tb_jtag_driver.svh"
`include "tb_jtag_bitbang.svh"
`include "tb_tests_tap.svh"
`include "tb_tests_diag.svh"
`include "tb_tests_tap_race.svh"
`include "tb_tests_link.svh"
`include "tb_tests_cover.svh"
`include "tb_tests_abort_race.svh"
`include "tb_tests_abort_release.svh"
`include "tb_tests_meet.svh"
`include "tb_tests_meet_rules.svh"
`include "tb_tests_timeout.svh"
`include "tb_tests_abort_reset.svh"
`include "tb_tests_enable_pause.svh"
`include "tb_tests_abort_copy.svh"
`include "tb_tests_pause.svh"
`include "tb_tests_link_lost.svh"
`include "tb_tests_boot_restart.svh"
`include "tb_tests_boot_held.svh"
`include "tb_tests_payload.svh"
`include "tb_tests_launch_keys.svh"
`include "tb_tests_launch_reset.svh"
`include "tb_tests_abort_after_reset.svh"
`include "tb_tests_segment.svh"

  // TEST SELECTION
  class tb_runner;
    virtual tb_apb_if apb;
    virtual tb_sys_if sys;

    function new(virtual tb_apb_if apb, virtual tb_sys_if sys);
      this.apb = apb;
      this.sys = sys;
    endfunction

    function tb_test create(string name);
      tb_test test;
      test = create_cover_test(name);
      if (test != null) return test;
      test = create_tap_race_test(name);
      if (test != null) return test;
      test = create_meet_test(name);
      if (test != null) return test;
      test = create_meet_rules_test(name);
      if (test != null) return test;
      test = create_timeout_test(name);
      if (test != null) return test;
      test = create_abort_reset_test(name);
      if (test != null) return test;
      test = create_enable_pause_test(name);
      if (test != null) return test;
      test = create_abort_copy_test(name);
      if (test != null) return test;
      test = create_abort_release_test(name);
      if (test != null) return test;
      test = create_pause_test(name);
      if (test != null) return test;
      test = create_link_lost_test(name);
      if (test != null) return test;
      test = create_boot_restart_test(name);
      if (test != null) return test;
      test = create_boot_held_test(name);
      if (test != null) return test;
      test = create_payload_test(name);
      if (test != null) return test;
      test = create_launch_keys_test(name);
      if (test != null) return test;
      test = create_launch_reset_test(name);
      if (test != null) return test;
      test = create_abort_after_reset_test(name);
      if (test != null) return test;
      test = create_segment_test(name);
      if (test != null) return test;
      case (name)
        "one_cluster": begin
          test_one_cluster t = new();
          test = t;
        end
        "random_chips": begin
          test_random_chips t = new();
          test = t;
        end
        "power_parallel": begin
          test_power_parallel t = new();
          test = t;
        end
        "corners": begin
          test_corners t = new();
          test = t;
        end
        "dr1_row_key": begin
          test_dr1_row_key t = new();
          test = t;
        end
        "dr2_committed": begin
          test_dr2_committed t = new();
          test = t;
        end
        "dr3_retry": begin
          test_dr3_retry t = new();
          test = t;
        end
        "dr5_locks": begin
          test_dr5_locks t = new();
          test = t;
        end
        "dr10_busy": begin
          test_dr10_busy t = new();
          test = t;
        end
        "raw_latency3": begin
          test_raw_latency3 t = new();
          test = t;
        end
        "march_fill": begin
          test_march_fill t = new();
          test = t;
        end
        "reset_midrun": begin
          test_reset_midrun t = new();
          test = t;
        end
        "abort_phases": begin
          test_abort_phases t = new();
          test = t;
        end
        "test_time": begin
          test_test_time t = new();
          test = t;
        end
        "regs_access": begin
          test_regs_access t = new();
          test = t;
        end
        "chain_mismatch": begin
          test_chain_mismatch t = new();
          test = t;
        end
        "array_all": begin
          test_array_all t = new();
          test = t;
        end
        "time_bound": begin
          test_time_bound t = new();
          test = t;
        end
        "chain_capture": begin
          test_chain_capture t = new();
          test = t;
        end
        "chain_errors": begin
          test_chain_errors t = new();
          test = t;
        end
        "launch_order": begin
          test_launch_order t = new();
          test = t;
        end
        "power_check": begin
          test_power_check t = new();
          test = t;
        end
        "link_resets": begin
          test_link_resets t = new();
          test = t;
        end
        "link_double_hub_reset": begin
          test_link_double_hub_reset t = new();
          test = t;
        end
        "link_late_ready": begin
          test_link_late_ready t = new();
          test = t;
        end
        "link_reset_compare": begin
          test_link_reset_compare t = new();
          test = t;
        end
        "link_chain_reset": begin
          test_link_chain_reset t = new();
          test = t;
        end
        "link_chain_pad": begin
          test_link_chain_pad t = new();
          test = t;
        end
        "link_program": begin
          test_link_program t = new();
          test = t;
        end
        "link_faults": begin
          test_link_faults t = new();
          test = t;
        end
        "link_cut_launch": begin
          test_link_cut_launch t = new();
          test = t;
        end
        "boot_accept": begin
          test_boot_accept t = new();
          test = t;
        end
        "boot_reset": begin
          test_boot_reset t = new();
          test = t;
        end
        "boot_bad_crc": begin
          test_boot_bad_crc t = new();
          test = t;
        end
        "fuse_accumulate": begin
          test_fuse_accumulate t = new();
          test = t;
        end
        "fuse_overflow": begin
          test_fuse_overflow t = new();
          test = t;
        end
        "fuse_refused_bit": begin
          test_fuse_refused_bit t = new();
          test = t;
        end
        "fuse_refused_header": begin
          test_fuse_refused_header t = new();
          test = t;
        end
        "chain_length": begin
          test_chain_length t = new();
          test = t;
        end
        "fuse_chain_length": begin
          test_fuse_chain_length t = new();
          test = t;
        end
        "boot_chain_length": begin
          test_boot_chain_length t = new();
          test = t;
        end
        "enable_stuck": begin
          test_enable_stuck t = new();
          test = t;
        end
        "fuse_enable_stuck": begin
          test_fuse_enable_stuck t = new();
          test = t;
        end
        "boot_enable_stuck": begin
          test_boot_enable_stuck t = new();
          test = t;
        end
        "fuse_chain_mismatch": begin
          test_fuse_chain_mismatch t = new();
          test = t;
        end
        "wafer_sort": begin
          test_wafer_sort t = new();
          test = t;
        end
        "fuse_locks": begin
          test_fuse_locks t = new();
          test = t;
        end
        "boot_chain_broken": begin
          test_boot_chain_broken t = new();
          test = t;
        end
        "fuse_chain_late": begin
          test_fuse_chain_late t = new();
          test = t;
        end
        "fuse_tap_reset": begin
          test_fuse_tap_reset t = new();
          test = t;
        end
        "tap_access": begin
          test_tap_access t = new();
          test = t;
        end
        "tap_trst": begin
          test_tap_trst t = new();
          test = t;
        end
        "tap_clk_reset": begin
          test_tap_clk_reset t = new();
          test = t;
        end
        "tap_network_run": begin
          test_tap_network_run t = new();
          test = t;
        end
        "tap_network_poll": begin
          test_tap_network_poll t = new();
          test = t;
        end
        "tap_chain_open": begin
          test_tap_chain_open t = new();
          test = t;
        end
        "tap_openocd": begin
          test_tap_openocd t = new();
          test = t;
        end
        "diag_order": begin
          test_diag_order t = new();
          test = t;
        end
        "diag_column": begin
          test_diag_column t = new();
          test = t;
        end
        "diag_overflow": begin
          test_diag_overflow t = new();
          test = t;
        end
        "diag_unrepairable": begin
          test_diag_unrepairable t = new();
          test = t;
        end
        "diag_clear": begin
          test_diag_clear t = new();
          test = t;
        end
        "diag_live": begin
          test_diag_live t = new();
          test = t;
        end
        "diag_capture": begin
          test_diag_capture t = new();
          test = t;
        end
        "abort_diag": begin
          test_abort_diag t = new();
          test = t;
        end
        "abort_prepare": begin
          test_abort_prepare t = new();
          test = t;
        end
        "abort_estimate": begin
          test_abort_estimate t = new();
          test = t;
        end
        "abort_end": begin
          test_abort_end t = new();
          test = t;
        end
        default: test = null;
      endcase
      return test;
    endfunction

    task run();
      string name;
      tb_test test;
      if (!$value$plusargs("test=%s", name)) name = "one_cluster";
      test = create(name);
      if (test == null) begin
        $display("TEST FAILED: %s (no such test)", name);
        $fatal(1, "unknown test");
      end
      test.setup(name, apb, sys);
      test.start();
    endtask
  endclass

endpackage
