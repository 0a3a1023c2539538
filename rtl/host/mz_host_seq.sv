// Core control and the mailbox command sequencer.
module mz_host_seq #(
    parameter mz_pkg::mz_cfg_t Cfg = mz_pkg::MzDefaultCfg,
    parameter int unsigned CoreResetCycles = 4
) (
    input  logic                                                  clk_i,
    // Assertions also read the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                                  ctrl_write_i,
    input  logic                                                  ctrl_run_i,
    input  logic                                                  ctrl_reset_i,
    input  logic                                                  cmd_write_i,
    input  logic                     [                       7:0] cmd_code_i,
    input  mz_pkg::word_t            [                       2:0] arg_i,
    input  mz_pkg::addr_t                                         boot_pc_i,
    output mz_pkg::word_t                                         core_ctrl_o,
    output mz_pkg::word_t                                         core_status_o,
    output mz_pkg::word_t                                         cmd_o,
    output mz_pkg::word_t                                         cmd_status_o,
    input  mz_pkg::mz_region_state_e [    mz_pkg::NumRegions-1:0] region_state_i,
    output logic                     [                       1:0] itcm_ways_o,
    output logic                                                  region_set_o,
    output logic                     [mz_pkg::RegionIdxWidth-1:0] region_set_idx_o,
    output mz_pkg::mz_region_state_e                              region_set_state_o,
    output logic                                                  flush_region_o,
    output logic                     [mz_pkg::RegionIdxWidth-1:0] flush_region_idx_o,
    output logic                                                  boot_o,
    output mz_pkg::addr_t                                         boot_pc_o,
    output logic                                                  quiesce_o,
    input  logic                                                  core_idle_i,
    output logic                                                  core_rst_no,
    input  mz_pkg::addr_t                                         committed_pc_i,
    input  logic                                                  core_running_i,
    input  logic                                                  core_wfi_i,
    input  logic                                                  core_halted_i,
    output logic                                                  mpu_switch_req_o,
    output logic                                                  mpu_switch_set_o,
    input  logic                                                  mpu_switch_done_i
);

  import mz_pkg::*;

  localparam int unsigned WayBytes = Cfg.icache_bytes / Cfg.icache_ways;
  localparam int unsigned MaxRepartWays = Cfg.icache_ways - 1;
  localparam int unsigned CounterWidth = $clog2(CoreResetCycles + 1);
  localparam int unsigned ErrWidth = 8;

  // CONVERTED WAYS
  // REPART is not built, so every I-cache way stays a cache way and region 4
  // has no size.
  assign itcm_ways_o = '0;

  // CORE CONTROL
  typedef enum logic [1:0] {
    CoreHeld,
    CoreRunning,
    CoreQuiesce,
    CoreReset
  } core_state_e;

  core_state_e core_state_q;
  core_state_e core_state_next;
  logic [CounterWidth-1:0] reset_count_q;
  logic run_request;
  logic reset_request;
  logic boot_q;
  addr_t boot_pc_q;
  logic core_rst_nq;

  assign run_request   = ctrl_write_i && ctrl_run_i;
  assign reset_request = ctrl_write_i && ctrl_reset_i;

  always_comb begin
    core_state_next = core_state_q;
    unique case (core_state_q)
      CoreHeld: begin
        if (reset_request) core_state_next = CoreQuiesce;
        else if (run_request) core_state_next = CoreRunning;
      end
      CoreRunning: if (reset_request) core_state_next = CoreQuiesce;
      CoreQuiesce: if (core_idle_i) core_state_next = CoreReset;
      CoreReset:
      if (reset_count_q == CounterWidth'(CoreResetCycles - 1)) core_state_next = CoreHeld;
      default: core_state_next = CoreHeld;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_state_q <= CoreHeld;
      reset_count_q <= '0;
      boot_q <= 1'b0;
      boot_pc_q <= '0;
      core_rst_nq <= 1'b0;
    end else begin
      core_state_q <= core_state_next;
      reset_count_q <= (core_state_q == CoreReset) ? reset_count_q + 1'b1 : '0;
      boot_q <= (core_state_q == CoreHeld) && (core_state_next == CoreRunning);
      if ((core_state_q == CoreHeld) && (core_state_next == CoreRunning)) begin
        boot_pc_q <= boot_pc_i;
      end
      core_rst_nq <= core_state_next != CoreReset;
    end
  end

  assign boot_o = boot_q;
  assign boot_pc_o = boot_pc_q;
  assign quiesce_o = core_state_q inside {CoreQuiesce, CoreReset};
  assign core_rst_no = core_rst_nq;

  assign core_ctrl_o = {30'd0, quiesce_o, core_state_q == CoreRunning};
  // HALTED is a debugger halt only. A core held by the sequencer shows
  // RUNNING and RESETTING low.
  assign core_status_o = {28'd0, core_halted_i, core_wfi_i, quiesce_o, core_running_i};

  // COMMITTED PC REGION
  mz_target_e pc_target;
  logic [RegionIdxWidth-1:0] pc_region;
  logic pc_in_itcm;

  mz_host_decode u_pc_decode (
      .addr_i     (committed_pc_i),
      .itcm_ways_i(itcm_ways_o),
      .target_o   (pc_target),
      .region_o   (pc_region)
  );

  // A held core has no committed PC to protect
  assign pc_in_itcm = (pc_target == TgtItcm) && (core_state_q inside {CoreRunning, CoreQuiesce});

  // COMMAND STATE
  typedef enum logic [3:0] {
    CmdIdle,
    CmdCheck,
    CmdSeal,
    CmdSealWait,
    CmdFlush,
    CmdInvalidate,
    CmdLive,
    CmdLiveWait,
    CmdMpuWait
  } cmd_state_e;

  cmd_state_e cmd_state_q;
  cmd_state_e cmd_state_next;
  logic [ErrWidth-1:0] cmd_q;
  logic busy_q;
  logic done_q;
  logic refused_q;
  logic [ErrWidth-1:0] err_q;
  logic [RegionIdxWidth-1:0] region_q;
  logic finish;
  mz_cmd_err_e finish_err;

  // ARGUMENT CHECKS
  logic region_valid;
  logic [RegionIdxWidth-1:0] region_arg;
  mz_region_state_e region_arg_state;
  word_t region_size;

  assign region_valid = (arg_i[0] < word_t'(NumRegions - 1)) ||
      ((arg_i[0] == word_t'(NumRegions - 1)) && (itcm_ways_o != '0));
  assign region_arg = RegionIdxWidth'(arg_i[0]);
  assign region_arg_state = region_valid ? region_state_i[region_arg] : RegionLoading;
  assign region_size = (region_arg < RegionIdxWidth'(NumRegions - 1)) ?
      word_t'(Cfg.itcm_region_bytes) : word_t'(itcm_ways_o) * word_t'(WayBytes);

  always_comb begin
    cmd_state_next = cmd_state_q;
    finish = 1'b0;
    finish_err = ErrNone;
    unique case (cmd_state_q)
      CmdIdle: if (cmd_write_i) cmd_state_next = CmdCheck;

      CmdCheck: begin
        finish = 1'b1;
        unique case (cmd_q)
          CmdOvlLoad: begin
            if (!region_valid || arg_i[1][3:0] != '0 || arg_i[2][3:0] != '0 ||
                arg_i[2] > region_size) begin
              finish_err = ErrBadArg;
            end else if (pc_in_itcm && pc_region == region_arg) begin
              finish_err = ErrRegionInUse;
            end else begin
              finish_err = ErrNotBuilt;
            end
          end
          CmdOvlCommit: begin
            if (!region_valid) begin
              finish_err = ErrBadArg;
            end else if (region_arg_state == RegionLoading) begin
              finish = 1'b0;
              cmd_state_next = CmdSeal;
            end else if (region_arg_state == RegionSealed) begin
              finish = 1'b0;
              cmd_state_next = CmdFlush;
            end else begin
              finish_err = ErrRegionState;
            end
          end
          CmdRepart: begin
            if (arg_i[0] > word_t'(MaxRepartWays)) begin
              finish_err = ErrBadArg;
            end else if (pc_in_itcm && pc_region == RegionIdxWidth'(NumRegions - 1)) begin
              finish_err = ErrRegionInUse;
            end else begin
              finish_err = ErrNotBuilt;
            end
          end
          CmdMpuCommit: begin
            if (arg_i[0] > word_t'(1)) begin
              finish_err = ErrBadArg;
            end else begin
              finish = 1'b0;
              cmd_state_next = CmdMpuWait;
            end
          end
          CmdDmaAbort:
          finish_err = (arg_i[0] > word_t'(Cfg.dma_channels - 1)) ? ErrBadArg : ErrNotBuilt;
          default: finish_err = ErrBadCommand;
        endcase
        if (finish) cmd_state_next = CmdIdle;
      end

      // OVL_COMMIT STEPS
      // A host write checked against the old state can still reach mz_tcm
      // after the seal. mz_tcm checks the state again at its grant and
      // answers SLVERR, so nothing is written into a SEALED region.
      CmdSeal: cmd_state_next = CmdSealWait;
      CmdSealWait: if (region_state_i[region_q] == RegionSealed) cmd_state_next = CmdFlush;
      CmdFlush: cmd_state_next = CmdInvalidate;
      CmdInvalidate: cmd_state_next = CmdLive;  // I-cache range invalidate goes here
      CmdLive: cmd_state_next = CmdLiveWait;
      CmdLiveWait: begin
        if (region_state_i[region_q] == RegionLive) begin
          finish = 1'b1;
          cmd_state_next = CmdIdle;
        end
      end
      // MPU_COMMIT
      CmdMpuWait: begin
        if (mpu_switch_done_i) begin
          finish = 1'b1;
          cmd_state_next = CmdIdle;
        end
      end

      default: cmd_state_next = CmdIdle;
    endcase
  end

  // STATUS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_state_q <= CmdIdle;
      cmd_q <= '0;
      busy_q <= 1'b0;
      done_q <= 1'b0;
      refused_q <= 1'b0;
      err_q <= '0;
      region_q <= '0;
    end else begin
      cmd_state_q <= cmd_state_next;
      if (cmd_write_i && busy_q) begin
        refused_q <= 1'b1;
      end else if (cmd_write_i) begin
        cmd_q <= cmd_code_i;
        busy_q <= 1'b1;
        done_q <= 1'b0;
        refused_q <= 1'b0;
        err_q <= '0;
      end
      if (cmd_state_q == CmdCheck) begin
        region_q <= region_arg;
      end
      if (finish) begin
        busy_q <= 1'b0;
        done_q <= 1'b1;
        err_q  <= finish_err;
      end
    end
  end

  assign cmd_o = word_t'(cmd_q);
  assign cmd_status_o = {16'd0, err_q, 5'd0, refused_q, done_q, busy_q};

  // REGION AND FETCH REQUESTS
  assign region_set_o = cmd_state_q inside {CmdSeal, CmdLive};
  assign region_set_idx_o = region_q;
  assign region_set_state_o = (cmd_state_q == CmdLive) ? RegionLive : RegionSealed;
  assign flush_region_o = cmd_state_q == CmdFlush;
  assign flush_region_idx_o = region_q;

  // MPU SET SWITCH
  assign mpu_switch_req_o = cmd_state_q == CmdMpuWait;
  assign mpu_switch_set_o = region_q[0];

  // ASSERTIONS
`ifndef SYNTHESIS
  busy_while_running :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (cmd_state_q != CmdIdle) |-> busy_q);

  idle_when_not_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !busy_q |-> cmd_state_q == CmdIdle);

  region_index_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      region_set_o || flush_region_o |-> region_q < RegionIdxWidth'(NumRegions));

  boot_only_when_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) boot_o |-> $past(
      core_state_q
  ) == CoreHeld && core_rst_no);

  core_reset_after_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(
      core_rst_no
  ) |-> $past(
      core_idle_i
  ) && $past(
      quiesce_o
  ));
`endif

endmodule
