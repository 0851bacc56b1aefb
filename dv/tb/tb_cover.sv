// Functional cover points at the block ports, counted in the coverage database.
module tb_cover_hub
  import tj_pkg::*;
#(
    parameter int N_CLUSTERS = 1,
    parameter int N_MEMS = 1,
    parameter bit HAS_TAP = 1,
    parameter bit HAS_FUSE = 1,
    parameter bit HAS_DIAG = 1
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  psel,
    input logic                                  penable,
    input logic                                  pwrite,
    input logic [                          15:0] paddr,
    input logic [                          31:0] pwdata,
    input logic [                           3:0] pstrb,
    input logic [                          31:0] prdata,
    input logic                                  pready,
    input logic                                  pslverr,
    input logic                                  tck,
    input logic                                  trst_n,
    input logic                                  tms,
    input logic                                  tdi,
    input logic                                  fuse_rd,
    input logic                                  fuse_pgm,
    input logic                                  repair_done,
    input logic                                  irq,
    input logic [N_CLUSTERS-1:0][           1:0] link_dn_valid,
    input logic [N_CLUSTERS-1:0][    LINK_W:0]   link_dn_data,
    input logic [N_CLUSTERS-1:0][           1:0] link_up_valid,
    input logic [N_CLUSTERS-1:0][    LINK_W:0]   link_up_data
);

  // Registers start random, so no point counts until the first reset has reached them.
  logic armed;

  initial begin
    armed = 1'b0;
    repeat (4) @(posedge clk);
    armed = 1'b1;
  end

  // REGISTER MAP
  localparam logic [15:0] A_CTRL = 16'h0008;
  localparam logic [15:0] A_STATUS = 16'h000C;
  localparam logic [15:0] A_ERROR = 16'h0010;
  localparam logic [15:0] A_BUDGET = 16'h001C;
  localparam logic [15:0] A_CHAIN_CTRL = 16'h0300;
  localparam logic [15:0] A_CHAIN_DATA = 16'h0304;
  localparam logic [15:0] A_FUSE_CTRL = 16'h0400;
  localparam logic [15:0] A_FUSE_STATUS = 16'h0404;
  localparam logic [15:0] A_FUSE_PULSE = 16'h0408;
  localparam logic [15:0] A_FUSE_ERR_ADDR = 16'h040C;
  localparam logic [15:0] A_BOOT_STATUS = 16'h0414;
  localparam logic [15:0] A_BOOT_CHAIN_ERR = 16'h0418;
  localparam logic [15:0] A_DIAG_CTRL = 16'h0500;
  localparam logic [15:0] A_DIAG_COUNT = 16'h0504;
  localparam logic [15:0] A_DIAG_OVERFLOW = 16'h0508;
  localparam logic [15:0] A_DIAG_COLLIDE = 16'h0528;

  function automatic bit is_result(logic [15:0] a);
    return a >= 16'h1000 && a < 16'h2000;
  endfunction

  function automatic bit is_unmapped(logic [15:0] a);
    if (a[1:0] != 2'b00) return 1;
    if (a <= 16'h017C) return 0;
    if (a >= 16'h0200 && a < 16'h0200 + 16'(4 * N_CLUSTERS)) return 0;
    if (a >= 16'h0280 && a < 16'h0300) return a >= 16'h0280 + 16'(4 * N_CLUSTERS);
    if (a == A_CHAIN_CTRL || a == A_CHAIN_DATA) return 0;
    if (a >= 16'h0400 && a <= 16'h05FC) return 0;
    if (is_result(a)) return int'(a[11:7]) >= N_CLUSTERS || int'(a[6:2]) >= N_MEMS;
    return 1;
  endfunction

  function automatic bit is_read_only(logic [15:0] a);
    return a inside {16'h0000, 16'h0004, A_STATUS, 16'h0020, 16'h0024, 16'h0038, 16'h003C} ||
        (a >= 16'h0280 && a < 16'h0300) || is_result(a);
  endfunction

  function automatic bit is_locked(logic [15:0] a);
    return a == A_BUDGET || (a >= 16'h0028 && a <= 16'h0034) || (a >= 16'h0040 && a <= 16'h017C);
  endfunction

  function automatic bit in_fuse_window(logic [15:0] a);
    return a >= 16'h0400 && a <= 16'h04FC;
  endfunction

  function automatic bit in_diag_window(logic [15:0] a);
    return a >= 16'h0500 && a <= 16'h05FC;
  endfunction

  // APB TRANSFERS
  logic        transfer;
  logic [15:0] wait_count;  // access-phase cycles without PREADY
  logic        first_cycle;  // first cycle after reset

  assign transfer = psel && penable && pready;

  always_ff @(posedge clk) begin
    if (!psel || (penable && pready)) wait_count <= '0;
    else if (penable) wait_count <= wait_count + 16'd1;
    first_cycle <= !rst_n;
  end

  // LINK STATE
  // A link follows the start handshake seen at these ports, as software sees LINK_READY.
  logic [N_CLUSTERS-1:0]              link_ready;
  logic [N_CLUSTERS-1:0]              sync_sent;
  logic [N_CLUSTERS-1:0][EPOCH_W-1:0] sync_epoch;
  logic [N_CLUSTERS-1:0]              group_open;  // launched, UP_DONE not yet back
  logic [N_CLUSTERS-1:0][15:0]        group_weight;
  logic [N_CLUSTERS-1:0]              launch_head;  // first beat of a DN_LAUNCH seen
  logic [N_CLUSTERS-1:0][16:0]        min_headroom;  // least free budget since the cluster went idle
  logic [16:0]                        reserved;

  always_comb begin
    reserved = '0;
    for (int c = 0; c < N_CLUSTERS; c++) if (group_open[c]) reserved += 17'(group_weight[c]);
  end

  // SHADOWS OF THE REGISTERS
  logic        run_busy;
  logic        fuse_busy;
  logic        chain_open;
  logic [15:0] budget;
  logic [15:0] pulse_width;
  logic        boot_busy;

  assign boot_busy = HAS_FUSE && !repair_done;

  // EVENTS
  // Each flag is one cycle wide and is set one cycle after what it reports.
  logic ev_unmapped, ev_read_only, ev_locked_run, ev_locked_boot, ev_locked_fuse, ev_chain_busy;
  logic ev_chain_command, ev_chain_link_down, ev_chain_link_lost, ev_result_link_down, ev_result_link_lost;
  logic ev_start_busy, ev_start_chain_open, ev_start_link, ev_start_config, ev_release_boot, ev_not_built;
  logic ev_fuse_program_busy, ev_fuse_program_link, ev_fuse_program_pulse, ev_fuse_window, ev_diag_window;
  logic ev_start_abort_idle, ev_abort_idle, ev_release, ev_enable_in_run, ev_result_in_run, ev_error_clear;
  logic [8:0] ev_error_code;
  logic ev_fuse_programmed, ev_fuse_empty, ev_fuse_refused, ev_fuse_failed, ev_fuse_err_addr;
  logic ev_boot_busy, ev_boot_done, ev_boot_bad_crc, ev_boot_chain_error, ev_boot_chain_err_reg, ev_boot_four;
  logic ev_diag_overflow, ev_diag_full, ev_diag_collide, ev_diag_clear;
  logic [31:0] ev_dn_op, ev_up_op;
  logic [7:0] ev_verdict, ev_done_verdict;
  logic [7:0] ev_retries;
  logic [4:0][2:0] ev_repair_pair;  // [new rows][new columns] of a REPAIRED or REPAIRABLE result
  logic [4:0] ev_fault_reason;
  logic [6:0] ev_chain_cmd;
  logic ev_chain_refused, ev_chain_marker_missing, ev_chain_marker_found;
  logic [4:0][2:0] ev_launch_spares;
  logic [3:0] ev_launch_segments;  // by row_seg_bits of the launched type
  logic ev_launch_diag, ev_launch_spare_only, ev_launch_verify_only, ev_launch_waited, ev_power_full;
  logic ev_link_lost, ev_link_lost_running, ev_sync_retry, ev_hub_reset_run, ev_hub_reset_boot;
  logic ev_link_timeout, ev_link_timeout_running;
  logic [2:0] ev_diag_phase;
  logic ev_launch_four, ev_launch_one;

  always_ff @(posedge clk) begin
    logic [15:0] a;
    logic [2:0] command;
    logic all_ready;
    logic lost;

    a = paddr;
    command = pwdata[2:0];
    all_ready = &link_ready;
    lost = wait_count > 16'd2;

    // defaults
    {ev_unmapped, ev_read_only, ev_locked_run, ev_locked_boot, ev_locked_fuse, ev_chain_busy} <= '0;
    {ev_chain_command, ev_chain_link_down, ev_chain_link_lost, ev_result_link_down, ev_result_link_lost} <= '0;
    {ev_start_busy, ev_start_chain_open, ev_start_link, ev_start_config, ev_release_boot, ev_not_built} <= '0;
    {ev_fuse_program_busy, ev_fuse_program_link, ev_fuse_program_pulse, ev_fuse_window, ev_diag_window} <= '0;
    {ev_start_abort_idle, ev_abort_idle, ev_release, ev_enable_in_run, ev_result_in_run, ev_error_clear} <= '0;
    ev_error_code <= '0;
    {ev_fuse_programmed, ev_fuse_empty, ev_fuse_refused, ev_fuse_failed, ev_fuse_err_addr} <= '0;
    {ev_boot_busy, ev_boot_done, ev_boot_bad_crc, ev_boot_chain_error, ev_boot_chain_err_reg, ev_boot_four} <= '0;
    {ev_diag_overflow, ev_diag_full, ev_diag_collide, ev_diag_clear} <= '0;
    ev_dn_op <= '0;
    ev_up_op <= '0;
    ev_verdict <= '0;
    ev_done_verdict <= '0;
    ev_retries <= '0;
    ev_repair_pair <= '0;
    ev_fault_reason <= '0;
    ev_chain_cmd <= '0;
    {ev_chain_refused, ev_chain_marker_missing, ev_chain_marker_found} <= '0;
    ev_launch_spares <= '0;
    ev_launch_segments <= '0;
    {ev_launch_diag, ev_launch_spare_only, ev_launch_verify_only, ev_launch_waited, ev_power_full} <= '0;
    {ev_link_lost, ev_link_lost_running, ev_sync_retry, ev_hub_reset_run, ev_hub_reset_boot} <= '0;
    {ev_link_timeout, ev_link_timeout_running} <= '0;
    ev_diag_phase <= '0;
    {ev_launch_four, ev_launch_one} <= '0;

    if (!rst_n) begin
      ev_hub_reset_run <= run_busy;
      ev_hub_reset_boot <= boot_busy && !first_cycle;
      run_busy <= 1'b0;
      fuse_busy <= 1'b0;
      chain_open <= 1'b0;
      budget <= '0;
      pulse_width <= 16'd100;
      link_ready <= '0;
      sync_sent <= '0;
      group_open <= '0;
      launch_head <= '0;
    end else begin

      // REFUSED ACCESSES
      if (transfer && pslverr) begin
        if (is_unmapped(a)) ev_unmapped <= 1'b1;
        else if (pwrite && is_read_only(a)) ev_read_only <= 1'b1;
        else if (pwrite && is_locked(a)) begin
          ev_locked_run <= run_busy;
          ev_locked_boot <= boot_busy;
          ev_locked_fuse <= fuse_busy;
        end else if (pwrite && (a == A_CHAIN_CTRL || a == A_CHAIN_DATA)) begin
          if (run_busy || boot_busy || fuse_busy) ev_chain_busy <= 1'b1;
          else if (a == A_CHAIN_CTRL && (command > 3'd5 || int'(pwdata[12:8]) >= N_CLUSTERS))
            ev_chain_command <= 1'b1;
          else if (lost) ev_chain_link_lost <= 1'b1;
          else ev_chain_link_down <= 1'b1;
          chain_open <= 1'b0;
        end else if (!pwrite && is_result(a)) begin
          if (lost) ev_result_link_lost <= 1'b1;
          else ev_result_link_down <= 1'b1;
        end else if (pwrite && a == A_CTRL && pstrb[0] && pwdata[0]) begin
          if (run_busy || boot_busy || fuse_busy) ev_start_busy <= 1'b1;
          else if (chain_open) ev_start_chain_open <= 1'b1;
          else if (!all_ready) ev_start_link <= 1'b1;
          else ev_start_config <= 1'b1;
        end else if (pwrite && a == A_CTRL && pstrb[0] && pwdata[2]) ev_release_boot <= 1'b1;
        else if (pwrite && !HAS_FUSE && in_fuse_window(a)) ev_not_built <= 1'b1;
        else if (pwrite && !HAS_DIAG && in_diag_window(a)) ev_not_built <= 1'b1;
        else if (pwrite && a == A_FUSE_CTRL && pwdata[0]) begin
          if (run_busy || boot_busy || fuse_busy) ev_fuse_program_busy <= 1'b1;
          else if (!all_ready) ev_fuse_program_link <= 1'b1;
          else if (pulse_width == 0) ev_fuse_program_pulse <= 1'b1;
        end else if (in_fuse_window(a)) ev_fuse_window <= 1'b1;
        else if (in_diag_window(a)) ev_diag_window <= 1'b1;
      end

      // ACCEPTED WRITES
      if (transfer && !pslverr && pwrite) begin
        if (a == A_CTRL && pstrb[0]) begin
          if (pwdata[0]) begin
            run_busy <= 1'b1;
            ev_start_abort_idle <= pwdata[1];
            for (int c = 0; c < N_CLUSTERS; c++) min_headroom[c] <= {1'b0, budget};
          end
          if (pwdata[1] && !pwdata[0] && !run_busy) ev_abort_idle <= 1'b1;
          if (pwdata[2]) ev_release <= 1'b1;
        end
        if (a == A_BUDGET) budget <= pwdata[15:0];
        if (a == A_FUSE_PULSE) pulse_width <= {pstrb[1] ? pwdata[15:8] : 8'h00, pstrb[0] ? pwdata[7:0] : 8'h00};
        if (a == A_FUSE_CTRL && pwdata[0]) fuse_busy <= 1'b1;
        if (a == A_CHAIN_CTRL && command <= 3'd2) chain_open <= 1'b1;
        if (a == A_CHAIN_CTRL && command inside {3'd4, 3'd5}) chain_open <= 1'b0;
        if (a >= 16'h0200 && a < 16'h0280 && run_busy) ev_enable_in_run <= 1'b1;
        if (a == A_ERROR) ev_error_clear <= 1'b1;
        if (a == A_DIAG_CTRL && pwdata[0]) ev_diag_clear <= 1'b1;
      end

      // READS
      if (transfer && !pslverr && !pwrite) begin
        if (a == A_STATUS) begin
          run_busy <= prdata[0];
          fuse_busy <= prdata[5];
        end
        if (a == A_CHAIN_CTRL) chain_open <= prdata[1];
        if (is_result(a) && run_busy) ev_result_in_run <= 1'b1;
        if (a == A_ERROR && prdata[3:0] != 0 && prdata[3:0] <= 4'd8) ev_error_code[prdata[3:0]] <= 1'b1;
        if (a == A_FUSE_STATUS) begin
          fuse_busy <= prdata[0];
          if (prdata[1] && !prdata[2] && prdata[15:8] != 0) ev_fuse_programmed <= 1'b1;
          if (prdata[1] && !prdata[2] && prdata[15:8] == 0) ev_fuse_empty <= 1'b1;
          if (prdata[1] && prdata[2] && prdata[3]) ev_fuse_refused <= 1'b1;
          if (prdata[1] && prdata[2] && !prdata[3]) ev_fuse_failed <= 1'b1;
        end
        if (a == A_FUSE_ERR_ADDR && prdata[31]) ev_fuse_err_addr <= 1'b1;
        if (a == A_BOOT_STATUS) begin
          ev_boot_busy <= prdata[0];
          ev_boot_done <= prdata[1];
          ev_boot_bad_crc <= prdata[2];
          ev_boot_chain_error <= prdata[3];
          ev_boot_four <= prdata[6:4] == 3'd4;
        end
        if (a == A_BOOT_CHAIN_ERR && prdata != 0) ev_boot_chain_err_reg <= 1'b1;
        if (a == A_DIAG_OVERFLOW && prdata != 0) ev_diag_overflow <= 1'b1;
        if (a == A_DIAG_COUNT && prdata[9:0] == 10'd512) ev_diag_full <= 1'b1;
        if (a == A_DIAG_COLLIDE && prdata != 0) ev_diag_collide <= 1'b1;
      end

      // LINK MESSAGES
      for (int c = 0; c < N_CLUSTERS; c++) begin
        logic [LINK_W-1:0] down;
        logic [LINK_W-1:0] up;
        logic [LINK_OP_W-1:0] op;
        down = link_dn_data[c][LINK_W-1:0];
        up = link_up_data[c][LINK_W-1:0];

        // downstream
        if (link_dn_valid[c][0]) begin
          launch_head[c] <= 1'b0;
          if (down[LINK_W-1]) begin
            op = down[38:34];
            ev_dn_op[op] <= 1'b1;
            if (op == DN_SYNC) begin
              // a DN_SYNC on a ready link follows only the answer time-out
              if (link_ready[c]) begin
                ev_link_timeout <= 1'b1;
                ev_link_timeout_running <= group_open[c];
                link_ready[c] <= 1'b0;
                group_open[c] <= 1'b0;
                min_headroom[c] <= {1'b0, budget};
              end
              sync_sent[c] <= 1'b1;
              sync_epoch[c] <= down[EPOCH_W-1:0];
              if (down[EPOCH_W-1:0] != 0) ev_sync_retry <= 1'b1;
            end
            if (op == DN_CHAIN && down[2:0] <= 3'd6) ev_chain_cmd[down[2:0]] <= 1'b1;
            if (op == DN_LAUNCH) begin
              launch_head[c] <= 1'b1;
              ev_launch_diag <= down[28];
              ev_launch_spare_only <= down[28:24] == 5'b00001;
              ev_launch_verify_only <= down[28:24] == 5'b01000;
              ev_launch_four <= down[3:0] == 4'b1111;
              ev_launch_one <= $countones(down[3:0]) == 1;
              group_weight[c] <= 16'($countones(down[3:0]));
            end
          end else if (launch_head[c]) begin
            // second beat: spare counts and weight of the group's type
            logic [15:0] weight;
            weight = 16'(down[36:29]) * group_weight[c];
            group_weight[c] <= weight;
            group_open[c] <= 1'b1;
            if (down[14:12] <= 3'd4 && down[16:15] <= 2'd2) ev_launch_spares[down[14:12]][down[16:15]] <= 1'b1;
            ev_launch_segments[down[38:37]] <= 1'b1;
            if (17'(weight) > min_headroom[c]) ev_launch_waited <= 1'b1;
          end
        end

        // upstream
        if (link_up_valid[c][0] && up[LINK_W-1]) begin
          op = up[38:34];
          ev_up_op[op] <= 1'b1;
          case (op)
            UP_READY: if (sync_sent[c] && up[EPOCH_W-1:0] == sync_epoch[c]) link_ready[c] <= 1'b1;
            UP_HELLO:
            if (link_ready[c]) begin
              ev_link_lost <= 1'b1;
              ev_link_lost_running <= group_open[c];
              link_ready[c] <= 1'b0;
              sync_sent[c] <= 1'b0;
              group_open[c] <= 1'b0;
              min_headroom[c] <= {1'b0, budget};
            end
            UP_DONE: begin
              for (int k = 0; k < LANES; k++) ev_done_verdict[up[3*k+:3]] <= 1'b1;
              group_open[c] <= 1'b0;
              min_headroom[c] <= {1'b0, budget};
            end
            UP_RESULT: begin
              ev_verdict[up[7:5]] <= 1'b1;
              ev_retries[up[10:8]] <= 1'b1;
              if (up[7:5] inside {VERDICT_REPAIRED, VERDICT_REPAIRABLE})
                ev_repair_pair[$countones(up[14:11])][$countones(up[16:15])] <= 1'b1;
            end
            UP_CHAIN: begin
              ev_chain_refused <= up[3];
              ev_chain_marker_missing <= up[2:0] == LCH_UPDATE && !up[3] && !up[4];
              ev_chain_marker_found <= up[2:0] == LCH_UPDATE && !up[3] && up[4];
            end
            UP_FAULT: if (up[7:5] <= 3'd4) ev_fault_reason[up[7:5]] <= 1'b1;
            UP_DIAG: if (up[6:5] <= 2'd2) ev_diag_phase[up[6:5]] <= 1'b1;
            default: ;
          endcase
        end

        // free budget while this cluster is idle
        if (!group_open[c] && run_busy && 17'({1'b0, budget}) - reserved < min_headroom[c])
          min_headroom[c] <= 17'({1'b0, budget}) - reserved;
      end
      if (run_busy && reserved != 0 && reserved == 17'(budget)) ev_power_full <= 1'b1;
    end
  end

  // TAP STATE
  // An IEEE 1149.1 state follower on the pins, to name the instruction each Update-IR selects.
  typedef enum logic [3:0] {
    TLR, RTI, SEL_DR, CAP_DR, SH_DR, EX1_DR, PA_DR, EX2_DR, UPD_DR,
    SEL_IR, CAP_IR, SH_IR, EX1_IR, PA_IR, EX2_IR, UPD_IR
  } tap_state_e;

  tap_state_e tap_state;
  logic [3:0] ir_shift;
  logic [3:0] instruction;
  logic       ir_updated;
  logic       tms_reset;  // Test-Logic-Reset entered through tms

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      tap_state <= TLR;
      instruction <= 4'h1;
      ir_updated <= 1'b0;
      tms_reset <= 1'b0;
    end else begin
      ir_updated <= tap_state == UPD_IR;
      tms_reset <= tap_state == SEL_IR && tms;
      if (tap_state == SH_IR) ir_shift <= {tdi, ir_shift[3:1]};
      if (tap_state == UPD_IR) instruction <= ir_shift;
      case (tap_state)
        TLR: tap_state <= tms ? TLR : RTI;
        RTI: tap_state <= tms ? SEL_DR : RTI;
        SEL_DR: tap_state <= tms ? SEL_IR : CAP_DR;
        CAP_DR: tap_state <= tms ? EX1_DR : SH_DR;
        SH_DR: tap_state <= tms ? EX1_DR : SH_DR;
        EX1_DR: tap_state <= tms ? UPD_DR : PA_DR;
        PA_DR: tap_state <= tms ? EX2_DR : PA_DR;
        EX2_DR: tap_state <= tms ? UPD_DR : SH_DR;
        UPD_DR: tap_state <= tms ? SEL_DR : RTI;
        SEL_IR: tap_state <= tms ? TLR : CAP_IR;
        CAP_IR: tap_state <= tms ? EX1_IR : SH_IR;
        SH_IR: tap_state <= tms ? EX1_IR : SH_IR;
        EX1_IR: tap_state <= tms ? UPD_IR : PA_IR;
        PA_IR: tap_state <= tms ? EX2_IR : PA_IR;
        EX2_IR: tap_state <= tms ? UPD_IR : SH_IR;
        default: tap_state <= tms ? SEL_DR : RTI;
      endcase
    end
  end

  // APB ACCESS CASES
  cov_pslverr_unmapped: cover property (@(posedge clk) armed && ev_unmapped);
  cov_pslverr_read_only: cover property (@(posedge clk) armed && ev_read_only);
  cov_pslverr_locked_run: cover property (@(posedge clk) armed && ev_locked_run);
  cov_pslverr_locked_boot: cover property (@(posedge clk) armed && ev_locked_boot);
  cov_pslverr_locked_fuse: cover property (@(posedge clk) armed && ev_locked_fuse);
  cov_pslverr_chain_busy: cover property (@(posedge clk) armed && ev_chain_busy);
  cov_pslverr_chain_command: cover property (@(posedge clk) armed && ev_chain_command);
  cov_pslverr_chain_link_down: cover property (@(posedge clk) armed && ev_chain_link_down);
  cov_pslverr_chain_link_lost: cover property (@(posedge clk) armed && ev_chain_link_lost);
  cov_pslverr_result_link_down: cover property (@(posedge clk) armed && ev_result_link_down);
  cov_pslverr_result_link_lost: cover property (@(posedge clk) armed && ev_result_link_lost);
  cov_pslverr_start_busy: cover property (@(posedge clk) armed && ev_start_busy);
  cov_pslverr_start_chain_open: cover property (@(posedge clk) armed && ev_start_chain_open);
  cov_pslverr_start_link: cover property (@(posedge clk) armed && ev_start_link);
  cov_pslverr_start_config: cover property (@(posedge clk) armed && ev_start_config);
  cov_pslverr_release_boot: cover property (@(posedge clk) armed && ev_release_boot);
  cov_pslverr_not_built: cover property (@(posedge clk) armed && ev_not_built);
  cov_pslverr_fuse_program_busy: cover property (@(posedge clk) armed && ev_fuse_program_busy);
  cov_pslverr_fuse_program_link: cover property (@(posedge clk) armed && ev_fuse_program_link);
  cov_pslverr_fuse_program_pulse: cover property (@(posedge clk) armed && ev_fuse_program_pulse);
  cov_pslverr_fuse_window: cover property (@(posedge clk) armed && ev_fuse_window);
  cov_pslverr_diag_window: cover property (@(posedge clk) armed && ev_diag_window);
  cov_apb_first_cycle: cover property (@(posedge clk) armed && rst_n && first_cycle && psel);
  cov_start_abort_idle: cover property (@(posedge clk) armed && ev_start_abort_idle);
  cov_abort_idle: cover property (@(posedge clk) armed && ev_abort_idle);
  cov_release: cover property (@(posedge clk) armed && ev_release);
  cov_enable_in_run: cover property (@(posedge clk) armed && ev_enable_in_run);
  cov_result_in_run: cover property (@(posedge clk) armed && ev_result_in_run);
  cov_error_clear: cover property (@(posedge clk) armed && ev_error_clear);
  cov_irq: cover property (@(posedge clk) armed && rst_n && irq);

  // ERROR CODES
  cov_error_busy: cover property (@(posedge clk) armed && ev_error_code[ERR_BUSY]);
  cov_error_config: cover property (@(posedge clk) armed && ev_error_code[ERR_CONFIG]);
  cov_error_chain: cover property (@(posedge clk) armed && ev_error_code[ERR_CHAIN]);
  cov_error_fuse_full: cover property (@(posedge clk) armed && ev_error_code[ERR_FUSE_FULL]);
  cov_error_fuse_bit: cover property (@(posedge clk) armed && ev_error_code[ERR_FUSE_BIT]);
  cov_error_fuse_crc: cover property (@(posedge clk) armed && ev_error_code[ERR_FUSE_CRC]);
  cov_error_not_built: cover property (@(posedge clk) armed && ev_error_code[ERR_NOT_BUILT]);
  cov_error_link: cover property (@(posedge clk) armed && ev_error_code[ERR_LINK]);

  // VERDICTS AND RESULT RECORDS
  cov_verdict_not_tested: cover property (@(posedge clk) armed && ev_verdict[VERDICT_NOT_TESTED]);
  cov_verdict_pass: cover property (@(posedge clk) armed && ev_verdict[VERDICT_PASS]);
  cov_verdict_repaired: cover property (@(posedge clk) armed && ev_verdict[VERDICT_REPAIRED]);
  cov_verdict_unrepairable: cover property (@(posedge clk) armed && ev_verdict[VERDICT_UNREPAIRABLE]);
  cov_verdict_verify_fail: cover property (@(posedge clk) armed && ev_verdict[VERDICT_VERIFY_FAIL]);
  cov_verdict_skipped: cover property (@(posedge clk) armed && ev_verdict[VERDICT_SKIPPED]);
  cov_verdict_aborted: cover property (@(posedge clk) armed && ev_verdict[VERDICT_ABORTED]);
  cov_verdict_repairable: cover property (@(posedge clk) armed && ev_verdict[VERDICT_REPAIRABLE]);
  cov_done_pass: cover property (@(posedge clk) armed && ev_done_verdict[VERDICT_PASS]);
  cov_done_repaired: cover property (@(posedge clk) armed && ev_done_verdict[VERDICT_REPAIRED]);
  cov_done_unrepairable: cover property (@(posedge clk) armed && ev_done_verdict[VERDICT_UNREPAIRABLE]);
  cov_done_verify_fail: cover property (@(posedge clk) armed && ev_done_verdict[VERDICT_VERIFY_FAIL]);
  cov_done_aborted: cover property (@(posedge clk) armed && ev_done_verdict[VERDICT_ABORTED]);
  cov_done_repairable: cover property (@(posedge clk) armed && ev_done_verdict[VERDICT_REPAIRABLE]);
  cov_retries_0: cover property (@(posedge clk) armed && ev_retries[0]);
  cov_retries_1: cover property (@(posedge clk) armed && ev_retries[1]);
  cov_retries_2: cover property (@(posedge clk) armed && ev_retries[2]);
  cov_retries_3: cover property (@(posedge clk) armed && ev_retries[3]);
  cov_retries_4: cover property (@(posedge clk) armed && ev_retries[4]);
  cov_retries_5: cover property (@(posedge clk) armed && ev_retries[5]);
  cov_retries_6: cover property (@(posedge clk) armed && ev_retries[6]);

  // new spare rows and columns of a found repair
  cov_repair_r0_c1: cover property (@(posedge clk) armed && ev_repair_pair[0][1]);
  cov_repair_r0_c2: cover property (@(posedge clk) armed && ev_repair_pair[0][2]);
  cov_repair_r1_c0: cover property (@(posedge clk) armed && ev_repair_pair[1][0]);
  cov_repair_r1_c1: cover property (@(posedge clk) armed && ev_repair_pair[1][1]);
  cov_repair_r1_c2: cover property (@(posedge clk) armed && ev_repair_pair[1][2]);
  cov_repair_r2_c0: cover property (@(posedge clk) armed && ev_repair_pair[2][0]);
  cov_repair_r2_c1: cover property (@(posedge clk) armed && ev_repair_pair[2][1]);
  cov_repair_r2_c2: cover property (@(posedge clk) armed && ev_repair_pair[2][2]);
  cov_repair_r3_c0: cover property (@(posedge clk) armed && ev_repair_pair[3][0]);
  cov_repair_r3_c1: cover property (@(posedge clk) armed && ev_repair_pair[3][1]);
  cov_repair_r3_c2: cover property (@(posedge clk) armed && ev_repair_pair[3][2]);
  cov_repair_r4_c0: cover property (@(posedge clk) armed && ev_repair_pair[4][0]);
  cov_repair_r4_c1: cover property (@(posedge clk) armed && ev_repair_pair[4][1]);
  cov_repair_r4_c2: cover property (@(posedge clk) armed && ev_repair_pair[4][2]);

  // spare rows and columns of the launched type
  cov_type_r0_c0: cover property (@(posedge clk) armed && ev_launch_spares[0][0]);
  cov_type_r1_c2: cover property (@(posedge clk) armed && ev_launch_spares[1][2]);
  cov_type_r2_c1: cover property (@(posedge clk) armed && ev_launch_spares[2][1]);
  cov_type_r3_c1: cover property (@(posedge clk) armed && ev_launch_spares[3][1]);
  cov_type_r3_c2: cover property (@(posedge clk) armed && ev_launch_spares[3][2]);
  cov_type_r4_c0: cover property (@(posedge clk) armed && ev_launch_spares[4][0]);
  cov_type_r4_c2: cover property (@(posedge clk) armed && ev_launch_spares[4][2]);
  cov_type_seg2: cover property (@(posedge clk) armed && ev_launch_segments[1]);
  cov_type_seg4: cover property (@(posedge clk) armed && ev_launch_segments[2]);

  // SCHEDULER AND POWER
  cov_launch_waited_power: cover property (@(posedge clk) armed && ev_launch_waited);
  cov_power_full: cover property (@(posedge clk) armed && ev_power_full);
  cov_launch_four_lanes: cover property (@(posedge clk) armed && ev_launch_four);
  cov_launch_one_lane: cover property (@(posedge clk) armed && ev_launch_one);
  cov_launch_diag: cover property (@(posedge clk) armed && ev_launch_diag);
  cov_launch_spare_only: cover property (@(posedge clk) armed && ev_launch_spare_only);
  cov_launch_verify_only: cover property (@(posedge clk) armed && ev_launch_verify_only);

  // LINK MESSAGES
  cov_dn_sync: cover property (@(posedge clk) armed && ev_dn_op[DN_SYNC]);
  cov_dn_elem: cover property (@(posedge clk) armed && ev_dn_op[DN_ELEM]);
  cov_dn_bg: cover property (@(posedge clk) armed && ev_dn_op[DN_BG]);
  cov_dn_sections: cover property (@(posedge clk) armed && ev_dn_op[DN_SECTIONS]);
  cov_dn_launch: cover property (@(posedge clk) armed && ev_dn_op[DN_LAUNCH]);
  cov_dn_abort: cover property (@(posedge clk) armed && ev_dn_op[DN_ABORT]);
  cov_dn_clear: cover property (@(posedge clk) armed && ev_dn_op[DN_CLEAR]);
  cov_dn_mark: cover property (@(posedge clk) armed && ev_dn_op[DN_MARK]);
  cov_dn_result: cover property (@(posedge clk) armed && ev_dn_op[DN_RESULT]);
  cov_dn_chain: cover property (@(posedge clk) armed && ev_dn_op[DN_CHAIN]);
  cov_dn_release: cover property (@(posedge clk) armed && ev_dn_op[DN_RELEASE]);
  cov_up_hello: cover property (@(posedge clk) armed && ev_up_op[UP_HELLO]);
  cov_up_ready: cover property (@(posedge clk) armed && ev_up_op[UP_READY]);
  cov_up_done: cover property (@(posedge clk) armed && ev_up_op[UP_DONE]);
  cov_up_result: cover property (@(posedge clk) armed && ev_up_op[UP_RESULT]);
  cov_up_chain: cover property (@(posedge clk) armed && ev_up_op[UP_CHAIN]);
  cov_up_diag: cover property (@(posedge clk) armed && ev_up_op[UP_DIAG]);
  cov_up_fault: cover property (@(posedge clk) armed && ev_up_op[UP_FAULT]);
  cov_fault_opcode: cover property (@(posedge clk) armed && ev_fault_reason[FAULT_OPCODE]);
  cov_fault_short: cover property (@(posedge clk) armed && ev_fault_reason[FAULT_SHORT]);
  cov_fault_orphan: cover property (@(posedge clk) armed && ev_fault_reason[FAULT_ORPHAN]);
  cov_fault_unexpected: cover property (@(posedge clk) armed && ev_fault_reason[FAULT_UNEXPECTED]);
  cov_link_lost: cover property (@(posedge clk) armed && ev_link_lost);
  cov_link_lost_running: cover property (@(posedge clk) armed && ev_link_lost_running);
  cov_link_sync_retry: cover property (@(posedge clk) armed && ev_sync_retry);
  cov_link_timeout: cover property (@(posedge clk) armed && ev_link_timeout);
  cov_link_timeout_running: cover property (@(posedge clk) armed && ev_link_timeout_running);
  cov_hub_reset_in_run: cover property (@(posedge clk) armed && ev_hub_reset_run);

  // CHAIN COMMANDS
  cov_chain_open_all: cover property (@(posedge clk) armed && ev_chain_cmd[LCH_OPEN_ALL]);
  cov_chain_open_new: cover property (@(posedge clk) armed && ev_chain_cmd[LCH_OPEN_NEW]);
  cov_chain_open: cover property (@(posedge clk) armed && ev_chain_cmd[LCH_OPEN]);
  cov_chain_open_paced: cover property (@(posedge clk) armed && ev_chain_cmd[LCH_OPEN_PACED]);
  cov_chain_update: cover property (@(posedge clk) armed && ev_chain_cmd[LCH_UPDATE]);
  cov_chain_close: cover property (@(posedge clk) armed && ev_chain_cmd[LCH_CLOSE]);
  cov_chain_commit: cover property (@(posedge clk) armed && ev_chain_cmd[LCH_COMMIT]);
  cov_chain_refused: cover property (@(posedge clk) armed && ev_chain_refused);
  cov_chain_marker_found: cover property (@(posedge clk) armed && ev_chain_marker_found);
  cov_chain_marker_missing: cover property (@(posedge clk) armed && ev_chain_marker_missing);

  // FUSE AND BOOT
  cov_fuse_pulse: cover property (@(posedge clk) armed && rst_n && fuse_pgm);
  cov_fuse_read: cover property (@(posedge clk) armed && rst_n && fuse_rd);
  cov_fuse_pulse_trst: cover property (@(posedge clk) armed && fuse_pgm && !trst_n && $past(trst_n));
  cov_fuse_pulse_tap_reset: cover property (@(posedge tck) armed && trst_n && tms && fuse_pgm &&
                                            (tap_state == SEL_IR || tap_state == TLR));
  cov_fuse_pulse_clk_reset: cover property (@(posedge clk) armed && !rst_n && $past(fuse_pgm));
  cov_fuse_programmed: cover property (@(posedge clk) armed && ev_fuse_programmed);
  cov_fuse_empty: cover property (@(posedge clk) armed && ev_fuse_empty);
  cov_fuse_refused: cover property (@(posedge clk) armed && ev_fuse_refused);
  cov_fuse_failed: cover property (@(posedge clk) armed && ev_fuse_failed);
  cov_fuse_err_addr: cover property (@(posedge clk) armed && ev_fuse_err_addr);
  cov_boot_busy: cover property (@(posedge clk) armed && ev_boot_busy);
  cov_boot_done: cover property (@(posedge clk) armed && ev_boot_done);
  cov_boot_bad_crc: cover property (@(posedge clk) armed && ev_boot_bad_crc);
  cov_boot_chain_error: cover property (@(posedge clk) armed && ev_boot_chain_error);
  cov_boot_chain_err_reg: cover property (@(posedge clk) armed && ev_boot_chain_err_reg);
  cov_boot_four_passes: cover property (@(posedge clk) armed && ev_boot_four);
  cov_boot_reset: cover property (@(posedge clk) armed && ev_hub_reset_boot);

  // DIAGNOSIS LOG
  cov_diag_overflow: cover property (@(posedge clk) armed && ev_diag_overflow);
  cov_diag_full: cover property (@(posedge clk) armed && ev_diag_full);
  cov_diag_collide: cover property (@(posedge clk) armed && ev_diag_collide);
  cov_diag_clear: cover property (@(posedge clk) armed && ev_diag_clear);
  cov_diag_word_spare: cover property (@(posedge clk) armed && ev_diag_phase[SEC_SPARE]);
  cov_diag_word_array: cover property (@(posedge clk) armed && ev_diag_phase[SEC_ARRAY]);
  cov_diag_word_verify: cover property (@(posedge clk) armed && ev_diag_phase[SEC_VERIFY]);

  // TAP
  cov_tap_idcode: cover property (@(posedge tck) armed && ir_updated && instruction == 4'h1);
  cov_tap_regacc: cover property (@(posedge tck) armed && ir_updated && instruction == 4'h8);
  cov_tap_network: cover property (@(posedge tck) armed && ir_updated && instruction == 4'h9);
  cov_tap_bypass: cover property (@(posedge tck) armed && ir_updated && instruction == 4'hF);
  cov_tap_other_code: cover property (@(posedge tck) armed && ir_updated && !(instruction inside {4'h1, 4'h8, 4'h9, 4'hF}));
  cov_tap_tms_reset: cover property (@(posedge tck) armed && tms_reset);
  cov_tap_trst: cover property (@(posedge clk) armed && rst_n && !trst_n && $past(trst_n));
endmodule

// Cover points at a cluster's ports.
module tb_cover_cluster
  import tj_pkg::*;
#(
    parameter int N_MEMS = 1
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic [                  1:0] dn_valid_i,
    input logic [             LINK_W:0] dn_data_i,
    input logic [                  1:0] up_valid_o,
    input logic [             LINK_W:0] up_data_o,
    input cmd_t                         cmd_o,
    input logic                         chain_en_o,
    input logic                         repair_done_o
);

  // Registers start random, so no point counts until the first reset has reached them.
  logic armed;

  initial begin
    armed = 1'b0;
    repeat (4) @(posedge clk);
    armed = 1'b1;
  end

  logic [LINK_W-1:0] beat;
  logic              first;
  logic [LINK_OP_W-1:0] op;
  logic              in_group;

  assign beat = dn_data_i[LINK_W-1:0];
  assign first = rst_n && dn_valid_i[0] && beat[LINK_W-1];
  assign op = beat[38:34];
  assign in_group = cmd_o.lane_valid != '0;

  // PROGRAM COPY
  // Kept from the downstream messages, to know how many operations an array section holds.
  logic [ELEMENTS-1:0][31:0] elem;
  logic [ELEM_W-1:0]         elem_index;
  logic [28:0]               elem_low;
  logic                      elem_head;
  logic                      launch_head;
  logic [1:0]                group_seg_bits;  // row_seg_bits of the last DN_LAUNCH
  logic [ELEM_W-1:0]         array_first;
  logic [ELEM_W-1:0]         array_last;
  logic [3:0]                addr_bits;
  logic                      diag_group;
  logic                      stopped;  // DN_ABORT or DN_SYNC reached the running group
  logic [31:0]               array_ops;
  logic [31:0]               expected_ops;
  logic                      ev_early_exit;

  always_comb begin
    expected_ops = '0;
    for (int e = 0; e < ELEMENTS; e++)
      if (e >= int'(array_first) && e <= int'(array_last) && !elem[e][31])
        expected_ops += 32'(elem[e][7:5]) << addr_bits;
  end

  always_ff @(posedge clk) begin
    ev_early_exit <= 1'b0;
    if (!rst_n) begin
      elem_head <= 1'b0;
      launch_head <= 1'b0;
      group_seg_bits <= '0;
      array_ops <= '0;
      stopped <= 1'b0;
    end else begin
      if (dn_valid_i[0]) elem_head <= 1'b0;
      if (dn_valid_i[0]) launch_head <= 1'b0;
      if (dn_valid_i[0] && !beat[LINK_W-1] && launch_head) group_seg_bits <= beat[38:37];
      if (first && op == DN_ELEM) begin
        elem_head <= 1'b1;
        elem_index <= beat[4:0];
        elem_low <= beat[33:5];
      end
      if (dn_valid_i[0] && !beat[LINK_W-1] && elem_head) elem[elem_index] <= {beat[2:0], elem_low};
      if (first && op == DN_SECTIONS) begin
        array_first <= beat[14:10];
        array_last <= beat[19:15];
      end
      if (first && op == DN_LAUNCH) begin
        launch_head <= 1'b1;
        addr_bits <= beat[32:29];
        diag_group <= beat[28];
        stopped <= 1'b0;
      end
      if (first && (op == DN_ABORT || op == DN_SYNC) && in_group) stopped <= 1'b1;

      // array section ends short of its length
      if (in_group && cmd_o.rmode == RMODE_COMMITTED) begin
        if (cmd_o.op_valid) array_ops <= array_ops + 32'd1;
      end else if (array_ops != 0) begin
        ev_early_exit <= array_ops < expected_ops && !stopped && !diag_group;
        array_ops <= '0;
      end
    end
  end

  // REPAIR PORT MODES
  cov_rmode_row_map: cover property (@(posedge clk) armed && cmd_o.op_valid && in_group && cmd_o.rmode == RMODE_ROW_MAP);
  cov_rmode_col_map: cover property (@(posedge clk) armed && cmd_o.op_valid && in_group && cmd_o.rmode == RMODE_COL_MAP);
  cov_rmode_committed: cover property (@(posedge clk) armed && cmd_o.op_valid && in_group && cmd_o.rmode == RMODE_COMMITTED);
  cov_rmode_active: cover property (@(posedge clk) armed && cmd_o.op_valid && in_group && cmd_o.rmode == RMODE_ACTIVE);
  cov_rmode_off_mission: cover property (@(posedge clk) armed && rst_n && !in_group && cmd_o.rmode == RMODE_OFF);

  // MANAGEMENT COMMANDS
  cov_mg_read: cover property (@(posedge clk) armed && cmd_o.mg_op == MG_READ);
  cov_mg_write: cover property (@(posedge clk) armed && cmd_o.mg_op == MG_WRITE);
  cov_mg_write_disable: cover property (@(posedge clk) armed && cmd_o.mg_op == MG_WRITE && !cmd_o.mg_en);
  cov_mg_write_element_seg2: cover property (@(posedge clk) armed && cmd_o.mg_op == MG_WRITE && !cmd_o.mg_col && cmd_o.mg_en && group_seg_bits == 2'd1);
  cov_mg_write_element_seg4: cover property (@(posedge clk) armed && cmd_o.mg_op == MG_WRITE && !cmd_o.mg_col && cmd_o.mg_en && group_seg_bits == 2'd2);
  cov_mg_capture_all: cover property (@(posedge clk) armed && cmd_o.mg_op == MG_CAPTURE_ALL);
  cov_mg_capture_new: cover property (@(posedge clk) armed && cmd_o.mg_op == MG_CAPTURE_NEW);
  cov_mg_update: cover property (@(posedge clk) armed && cmd_o.mg_op == MG_UPDATE);
  cov_mg_commit: cover property (@(posedge clk) armed && cmd_o.mg_op == MG_COMMIT);
  cov_mg_clear_new: cover property (@(posedge clk) armed && cmd_o.mg_op == MG_CLEAR_NEW);
  cov_mg_with_operation: cover property (@(posedge clk) armed && cmd_o.mg_op != MG_NONE && cmd_o.op_valid);

  // ABORT IN EACH PHASE
  cov_abort_spare_rows: cover property (@(posedge clk) armed && first && op == DN_ABORT && in_group && cmd_o.rmode == RMODE_ROW_MAP);
  cov_abort_spare_cols: cover property (@(posedge clk) armed && first && op == DN_ABORT && in_group && cmd_o.rmode == RMODE_COL_MAP);
  cov_abort_array: cover property (@(posedge clk) armed && first && op == DN_ABORT && in_group && cmd_o.rmode == RMODE_COMMITTED);
  cov_abort_verify: cover property (@(posedge clk) armed && first && op == DN_ABORT && in_group && cmd_o.rmode == RMODE_ACTIVE);
  cov_sync_in_group: cover property (@(posedge clk) armed && first && op == DN_SYNC && in_group);
  cov_launch_in_group: cover property (@(posedge clk) armed && first && op == DN_LAUNCH && in_group);

  // GROUP FLOW
  cov_early_exit: cover property (@(posedge clk) armed && ev_early_exit);
  cov_cluster_reset_in_group: cover property (@(posedge clk) armed && !rst_n && $past(rst_n && in_group));
  cov_cluster_release: cover property (@(posedge clk) armed && rst_n && repair_done_o && !$past(repair_done_o));
  cov_shift_in_group: cover property (@(posedge clk) armed && rst_n && dn_valid_i[1] && in_group);
endmodule

// Cover points at a collar's ports.
module tb_cover_collar
  import tj_pkg::*;
(
    input logic  clk,
    input logic  rst_n,
    input cmd_t  cmd_i,
    input resp_t resp_o,
    input logic  func_ce_i,
    input logic  func_busy_o,
    input logic  repair_done_i,
    input logic  chain_en_i,
    input logic [MAX_SPARE_ROWS-1:0] mem_rr_en_o,
    input logic [MAX_SPARE_COLS-1:0] mem_rc_en_o
);

  // Registers start random, so no point counts until the first reset has reached them.
  logic armed;

  initial begin
    armed = 1'b0;
    repeat (4) @(posedge clk);
    armed = 1'b1;
  end

  cov_collar_func_access: cover property (@(posedge clk) armed && rst_n && func_ce_i && !func_busy_o);
  cov_collar_func_blocked: cover property (@(posedge clk) armed && rst_n && func_ce_i && func_busy_o);
  cov_collar_state_response: cover property (@(posedge clk) armed && rst_n && resp_o.state);
  cov_collar_fail_response: cover property (@(posedge clk) armed && rst_n && resp_o.fail);
  cov_collar_row_and_column: cover property (@(posedge clk) armed && rst_n && !func_busy_o && mem_rr_en_o != 0 && mem_rc_en_o != 0);
  cov_collar_four_rows: cover property (@(posedge clk) armed && rst_n && !func_busy_o && mem_rr_en_o == 4'hF);
  cov_collar_mg_and_shift: cover property (@(posedge clk) armed && rst_n && chain_en_i && cmd_i.mg_op != MG_NONE);
endmodule

// Cover points at an analyzer lane.
module tb_cover_lane
  import tj_pkg::*;
(
    input logic          clk,
    input logic          load,
    input logic          load_verify,
    input repair_state_t state,
    input logic          all_failed,
    input logic          result_valid,
    input logic          repairable,
    input repair_state_t repair
);

  // Registers start random, so no point counts until the first reset has reached them.
  logic armed;

  initial begin
    armed = 1'b0;
    repeat (4) @(posedge clk);
    armed = 1'b1;
  end

  repair_state_t loaded;  // state of the last plain load
  logic          committed;
  logic          replace_row;
  logic          replace_col;

  always_ff @(posedge clk) if (load && !load_verify) loaded <= state;

  always_comb begin
    committed = (loaded.row_en & loaded.row_committed) != 0 || (loaded.col_en & loaded.col_committed) != 0;
    replace_row = 1'b0;
    for (int i = 0; i < MAX_SPARE_ROWS; i++)
      for (int j = 0; j < MAX_SPARE_ROWS; j++)
        if (repair.row_en[i] && loaded.row_en[j] && loaded.row_committed[j] && repair.row_addr[i] == loaded.row_addr[j])
          replace_row = 1'b1;
    replace_col = repair.col_en[1] && loaded.col_en[0] && loaded.col_committed[0] && repair.col_bit[1] == loaded.col_bit[0];
  end

  cov_win_with_committed: cover property (@(posedge clk) armed && result_valid && repairable && committed && repair != '0);
  cov_win_replacement_row: cover property (@(posedge clk) armed && result_valid && repairable && replace_row);
  cov_win_replacement_col: cover property (@(posedge clk) armed && result_valid && repairable && replace_col);
  cov_lane_all_failed: cover property (@(posedge clk) armed && all_failed && !$past(all_failed));
  cov_lane_unrepairable: cover property (@(posedge clk) armed && result_valid && !repairable);
endmodule

bind tj_top tb_cover_hub #(
    .N_CLUSTERS(N_CLUSTERS),
    .N_MEMS(N_MEMS),
    .HAS_TAP(HAS_TAP),
    .HAS_FUSE(HAS_FUSE),
    .HAS_DIAG(HAS_DIAG)
) cover_hub (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pwdata(pwdata),
    .pstrb(pstrb),
    .prdata(prdata),
    .pready(pready),
    .pslverr(pslverr),
    .tck(tck),
    .trst_n(trst_n),
    .tms(tms),
    .tdi(tdi),
    .fuse_rd(fuse_rd),
    .fuse_pgm(fuse_pgm),
    .repair_done(repair_done),
    .irq(irq),
    .link_dn_valid(link_dn_valid),
    .link_dn_data(link_dn_data),
    .link_up_valid(link_up_valid),
    .link_up_data(link_up_data)
);

// The full-size bench links the cluster as a prebuilt library, so nothing binds inside it there.
`ifndef TB_CLUSTER_LIB
bind tj_cluster tb_cover_cluster #(
    .N_MEMS(N_MEMS)
) cover_cluster (
    .clk(clk),
    .rst_n(rst_n),
    .dn_valid_i(dn_valid_i),
    .dn_data_i(dn_data_i),
    .up_valid_o(up_valid_o),
    .up_data_o(up_data_o),
    .cmd_o(cmd_o),
    .chain_en_o(chain_en_o),
    .repair_done_o(repair_done_o)
);
`endif

bind tj_collar tb_cover_collar cover_collar (
    .clk(clk),
    .rst_n(rst_n),
    .cmd_i(cmd_i),
    .resp_o(resp_o),
    .func_ce_i(func_ce_i),
    .func_busy_o(func_busy_o),
    .repair_done_i(repair_done_i),
    .chain_en_i(chain_en_i),
    .mem_rr_en_o(mem_rr_en_o),
    .mem_rc_en_o(mem_rc_en_o)
);

`ifndef TB_CLUSTER_LIB
bind tj_bira_if tb_cover_lane cover_lane (
    .clk(tb_top.clk),
    .load(load),
    .load_verify(load_verify),
    .state(state),
    .all_failed(all_failed),
    .result_valid(result_valid),
    .repairable(repairable),
    .repair(repair)
);
`endif
