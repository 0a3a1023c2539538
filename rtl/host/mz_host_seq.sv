// Core control and the mailbox command sequencer.
module mz_host_seq #(
    parameter mz_pkg::mz_cfg_t Cfg = mz_pkg::MzDefaultCfg,
    parameter int unsigned CoreResetCycles = 4
) (
    input  logic                                                   clk_i,
    // Assertions also read the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                   rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                                   ctrl_write_i,
    input  logic                                                   ctrl_run_i,
    input  logic                                                   ctrl_reset_i,
    input  logic                                                   cmd_write_i,
    input  logic                     [$bits(mz_pkg::mz_cmd_e)-1:0] cmd_code_i,
    input  mz_pkg::word_t            [                        2:0] arg_i,
    input  mz_pkg::addr_t                                          boot_pc_i,
    output mz_pkg::word_t                                          core_ctrl_o,
    output mz_pkg::word_t                                          core_status_o,
    output mz_pkg::word_t                                          cmd_o,
    output mz_pkg::word_t                                          cmd_status_o,
    output logic                                                   cmd_ended_o,
    input  mz_pkg::mz_region_state_e [     mz_pkg::NumRegions-1:0] region_state_i,
    output logic                     [                        1:0] itcm_ways_o,
    output logic                                                   region_set_o,
    output logic                     [ mz_pkg::RegionIdxWidth-1:0] region_set_idx_o,
    output mz_pkg::mz_region_state_e                               region_set_state_o,
    output logic                                                   flush_region_o,
    output logic                     [ mz_pkg::RegionIdxWidth-1:0] flush_region_idx_o,
    output logic                                                   boot_o,
    output mz_pkg::addr_t                                          boot_pc_o,
    output logic                                                   quiesce_o,
    input  logic                                                   core_idle_i,
    output logic                                                   core_rst_no,
    input  mz_pkg::addr_t                                          committed_pc_i,
    input  logic                                                   core_running_i,
    input  logic                                                   core_wfi_i,
    input  logic                     [                        2:0] ovl_ch_i,
    output mz_pkg::mz_dma_cmd_t                                    dma_cmd_o,
    input  mz_pkg::mz_dma_state_t                                  dma_state_i,
    output mz_pkg::mz_cache_range_t                                icache_inval_o,
    input  logic                                                   inval_done_i,
    output logic                     [        Cfg.icache_ways-1:0] release_ways_o,
    input  logic                                                   release_done_i,
    input  logic                                                   core_halted_i,
    output logic                                                   mpu_switch_req_o,
    output logic                                                   mpu_switch_set_o,
    input  logic                                                   mpu_switch_done_i
);

  import mz_pkg::*;

  localparam int unsigned WayBytes = Cfg.icache_bytes / Cfg.icache_ways;
  localparam int unsigned MaxRepartWays = Cfg.icache_ways - 1;
  localparam int unsigned CounterWidth = $clog2(CoreResetCycles + 1);
  localparam int unsigned ErrWidth = 8;

  // CONVERTED WAYS
  logic [1:0] itcm_ways_q;
  logic [1:0] ways_q;  // count asked for by the running REPART

  assign itcm_ways_o = itcm_ways_q;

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

  // HALTED is a debugger halt only. A held core shows RUNNING and RESETTING low.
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
  typedef enum logic [4:0] {
    CmdIdle,
    CmdCheck,
    CmdSeal,
    CmdSealWait,
    CmdFlush,
    CmdInvalidate,
    CmdLive,
    CmdLiveWait,
    CmdLoadSet,
    CmdLoadWait,
    CmdLoadFlush,
    CmdLoadStart,
    CmdTransferWait,
    CmdAbort,
    CmdAbortWait,
    CmdRepartRelease,
    CmdRepartFlush,
    CmdRepartSet,
    CmdMpuWait
  } cmd_state_e;

  cmd_state_e cmd_state_q;
  cmd_state_e cmd_state_next;
  logic [$bits(mz_cmd_e)-1:0] cmd_q;  // raw code, which may name no command
  logic busy_q;
  logic done_q;
  logic ended_q;  // first cycle of DONE
  logic refused_q;
  logic [ErrWidth-1:0] err_q;
  logic [RegionIdxWidth-1:0] region_q;
  logic finish;
  mz_cmd_err_e finish_err;

  // OVERLAY TRANSFER
  typedef enum logic [1:0] {
    OvlIdle,
    OvlRun,
    OvlSeal,
    OvlSealWait
  } ovl_state_e;

  ovl_state_e ovl_state_q;
  logic ovl_open_q;
  logic [RegionIdxWidth-1:0] ovl_region_q;
  dma_channel_t ovl_channel_q;
  addr_t ovl_src[NumRegions];
  word_t ovl_len[NumRegions];
  mz_cmd_err_e ovl_result_q[NumRegions];
  logic result_clear;
  logic [RegionIdxWidth-1:0] result_clear_idx;
  dma_channel_t abort_channel_q;
  logic abort_in_wait;
  logic abort_in_wait_q;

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
            end else if (dma_state_i.busy[ovl_ch_i] || ovl_open_q) begin
              finish_err = ErrBusy;
            end else begin
              finish = 1'b0;
              cmd_state_next = CmdLoadSet;
            end
          end
          CmdOvlCommit: begin
            if (!region_valid) begin
              finish_err = ErrBadArg;
            end else if (ovl_open_q && ovl_region_q == region_arg) begin
              finish = 1'b0;
              cmd_state_next = CmdTransferWait;
            end else if (ovl_result_q[region_arg] != ErrNone) begin
              finish_err = ovl_result_q[region_arg];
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
            end else if (ovl_open_q && ovl_region_q == RegionIdxWidth'(NumRegions - 1)) begin
              finish_err = ErrBusy;
            end else if (arg_i[0] != word_t'(itcm_ways_q)) begin
              finish = 1'b0;
              cmd_state_next = CmdRepartRelease;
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
          CmdDmaAbort: begin
            if (arg_i[0] > word_t'(Cfg.dma_channels - 1)) begin
              finish_err = ErrBadArg;
            end else begin
              finish = 1'b0;
              cmd_state_next = CmdAbort;
            end
          end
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
      CmdInvalidate: begin
        if (!icache_inval_o.valid || inval_done_i) cmd_state_next = CmdLive;
      end
      CmdLive: cmd_state_next = CmdLiveWait;
      CmdLiveWait: begin
        if (region_state_i[region_q] == RegionLive) begin
          finish = 1'b1;
          cmd_state_next = CmdIdle;
        end
      end

      // OVL_LOAD STEPS
      // A core START can take channel OVL_CH after the check, and the start
      // then ends with BUSY, leaving the region LOADING.
      CmdLoadSet:   cmd_state_next = CmdLoadWait;
      CmdLoadWait:  if (region_state_i[region_q] == RegionLoading) cmd_state_next = CmdLoadFlush;
      CmdLoadFlush: cmd_state_next = CmdLoadStart;
      CmdLoadStart: begin
        finish = 1'b1;
        finish_err = dma_state_i.ovl_taken ? ErrNone : ErrBusy;
        cmd_state_next = CmdIdle;
      end

      // OVL_COMMIT WAIT
      // The transfer closes only after a good one has sealed the region
      CmdTransferWait: begin
        if (!ovl_open_q) begin
          if (ovl_result_q[region_q] != ErrNone) begin
            finish = 1'b1;
            finish_err = ovl_result_q[region_q];
            cmd_state_next = CmdIdle;
          end else begin
            cmd_state_next = CmdFlush;
          end
        end
      end

      // DMA_ABORT STEPS
      CmdAbort: cmd_state_next = CmdAbortWait;
      CmdAbortWait: begin
        if (!dma_state_i.busy[abort_channel_q]) begin
          finish = 1'b1;
          cmd_state_next = CmdIdle;
        end
      end

      // MPU_COMMIT
      // A switch made just before the core-reset sequence is undone by the
      // reset, so its done is ignored and the switch is asked for again.
      CmdMpuWait: begin
        if (mpu_switch_done_i && !quiesce_o) begin
          finish = 1'b1;
          cmd_state_next = CmdIdle;
        end
      end

      // REPART STEPS
      CmdRepartRelease: if (release_done_i) cmd_state_next = CmdRepartFlush;
      CmdRepartFlush: cmd_state_next = CmdRepartSet;
      CmdRepartSet: begin
        finish = 1'b1;
        cmd_state_next = CmdIdle;
      end
      default: cmd_state_next = CmdIdle;
    endcase
  end

  // A DMA_ABORT written while OVL_COMMIT waits for its transfer is taken
  assign abort_in_wait = cmd_write_i && busy_q && (cmd_state_q == CmdTransferWait) &&
      (cmd_code_i == CmdDmaAbort);

  assign result_clear = finish && (finish_err inside {ErrTransfer, ErrAborted});
  assign result_clear_idx = (cmd_state_q == CmdCheck) ? region_arg : region_q;

  // STATUS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_state_q <= CmdIdle;
      cmd_q <= '0;
      busy_q <= 1'b0;
      done_q <= 1'b0;
      ended_q <= 1'b0;
      refused_q <= 1'b0;
      err_q <= '0;
      region_q <= '0;
      ways_q <= '0;
    end else begin
      cmd_state_q <= cmd_state_next;
      ended_q <= finish;
      if (cmd_write_i && busy_q && !abort_in_wait) begin
        refused_q <= 1'b1;
      end else if (cmd_write_i && !busy_q) begin
        cmd_q <= cmd_code_i;
        busy_q <= 1'b1;
        done_q <= 1'b0;
        refused_q <= 1'b0;
        err_q <= '0;
      end
      if (cmd_state_q == CmdCheck) begin
        region_q <= region_arg;
      end
      if (cmd_state_q == CmdCheck && cmd_q == CmdRepart) begin
        region_q <= RegionIdxWidth'(NumRegions - 1);
        ways_q   <= arg_i[0][1:0];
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
  assign cmd_ended_o = ended_q;

  // OVERLAY TRACKING
  // The transfer is followed after the command has ended. Its seal waits for
  // a cycle in which no command step drives the region request.
  logic cmd_region_set;
  logic ovl_seal_fire;
  logic ovl_ended;

  assign cmd_region_set = cmd_state_q inside {CmdSeal, CmdLive, CmdLoadSet, CmdRepartSet};
  assign ovl_seal_fire = (ovl_state_q == OvlSeal) && !cmd_region_set;
  assign ovl_ended = (ovl_state_q == OvlRun) && !dma_state_i.busy[ovl_channel_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ovl_state_q <= OvlIdle;
      ovl_open_q <= 1'b0;
      ovl_region_q <= '0;
      ovl_channel_q <= '0;
      abort_channel_q <= '0;
      abort_in_wait_q <= 1'b0;
      for (int r = 0; r < NumRegions; r++) begin
        ovl_src[r] <= '0;
        ovl_len[r] <= '0;
        ovl_result_q[r] <= ErrNone;
      end
    end else begin
      abort_in_wait_q <= abort_in_wait;

      if (cmd_state_q == CmdCheck && cmd_state_next == CmdLoadSet) begin
        ovl_src[region_arg] <= arg_i[1];
        ovl_len[region_arg] <= arg_i[2];
        ovl_result_q[region_arg] <= ErrNone;
        ovl_channel_q <= ovl_ch_i;
      end
      if (cmd_state_q == CmdCheck && cmd_state_next == CmdAbort) begin
        abort_channel_q <= dma_channel_t'(arg_i[0]);
      end
      if (result_clear) begin
        ovl_result_q[result_clear_idx] <= ErrNone;
      end

      unique case (ovl_state_q)
        OvlIdle: begin
          if (cmd_state_q == CmdLoadStart && dma_state_i.ovl_taken) begin
            ovl_state_q  <= OvlRun;
            ovl_open_q   <= 1'b1;
            ovl_region_q <= region_q;
          end
        end
        OvlRun: begin
          if (ovl_ended) begin
            if (dma_state_i.done[ovl_channel_q]) begin
              ovl_state_q <= OvlSeal;
            end else begin
              ovl_state_q <= OvlIdle;
              ovl_open_q <= 1'b0;
              ovl_result_q[ovl_region_q] <= dma_state_i.error[ovl_channel_q] ?
                  ErrTransfer : ErrAborted;
            end
          end
        end
        OvlSeal: if (ovl_seal_fire) ovl_state_q <= OvlSealWait;
        OvlSealWait: begin
          if (region_state_i[ovl_region_q] == RegionSealed) begin
            ovl_state_q <= OvlIdle;
            ovl_open_q  <= 1'b0;
          end
        end
        default: ovl_state_q <= OvlIdle;
      endcase
    end
  end

  // DMA REQUESTS
  always_comb begin
    dma_cmd_o = '0;
    dma_cmd_o.ovl_start = cmd_state_q == CmdLoadStart;
    dma_cmd_o.ovl_channel = ovl_channel_q;
    dma_cmd_o.ovl_src = ovl_src[region_q];
    dma_cmd_o.ovl_dst = (region_q < RegionIdxWidth'(NumRegions - 1)) ?
        addr_t'(region_q) * addr_t'(Cfg.itcm_region_bytes) : Region4Base;
    dma_cmd_o.ovl_len = ovl_len[region_q];
    if (cmd_state_q == CmdAbort) begin
      dma_cmd_o.abort_request = 1'b1;
      dma_cmd_o.abort_channel = abort_channel_q;
    end else if (abort_in_wait_q && arg_i[0] <= word_t'(Cfg.dma_channels - 1)) begin
      dma_cmd_o.abort_request = 1'b1;
      dma_cmd_o.abort_channel = dma_channel_t'(arg_i[0]);
    end
  end

  // REGION AND FETCH REQUESTS
  always_comb begin
    region_set_o = cmd_region_set || ovl_seal_fire;
    region_set_idx_o = cmd_region_set ? region_q : ovl_region_q;
    unique case (cmd_state_q)
      CmdLive: region_set_state_o = RegionLive;
      CmdLoadSet, CmdRepartSet: region_set_state_o = RegionLoading;
      default: region_set_state_o = RegionSealed;
    endcase
  end

  assign flush_region_o = cmd_state_q inside {CmdFlush, CmdLoadFlush, CmdRepartFlush};
  assign flush_region_idx_o = region_q;

  // REPART WAYS
  // The ways stay released up to the switch to keep fills away from them in
  // between. The way map is in the system reset domain and survives a core
  // reset.
  always_comb begin
    release_ways_o = '0;
    for (int unsigned way = 1; way < Cfg.icache_ways; way++) begin
      if (((Cfg.icache_ways - way) <= 32'(ways_q)) != ((Cfg.icache_ways - way) <= 32'(itcm_ways_q)))
      begin
        release_ways_o[way] = cmd_state_q inside {CmdRepartRelease, CmdRepartFlush, CmdRepartSet};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      itcm_ways_q <= '0;
    end else if (cmd_state_q == CmdRepartSet) begin
      itcm_ways_q <= ways_q;
    end
  end

  // OVERLAY SOURCE INVALIDATE
  // OVL_COMMIT also drops the I-cache lines of the DRAM range that the
  // region's last OVL_LOAD read, so no old copy of the image is fetched.
  logic [AddrWidth:0] ovl_end;

  assign ovl_end = {1'b0, ovl_src[region_q]} + {1'b0, ovl_len[region_q]} - 1'b1;

  always_comb begin
    icache_inval_o = '0;
    icache_inval_o.valid = (cmd_state_q == CmdInvalidate) && (ovl_len[region_q] != '0);
    icache_inval_o.base = ovl_src[region_q];
    icache_inval_o.limit = ovl_end[AddrWidth] ? '1 : ovl_end[AddrWidth-1:0];
  end

  // MPU SET SWITCH
  // The request waits out the core-reset sequence, which returns the MPU to
  // set 0. It rises in the first cycle after the reset, so the named set is
  // active when the command ends.
  assign mpu_switch_req_o = (cmd_state_q == CmdMpuWait) && !quiesce_o;
  assign mpu_switch_set_o = region_q[0];

  // ASSERTIONS
`ifndef SYNTHESIS
  repart_changes_ways :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_state_q inside {CmdRepartRelease, CmdRepartFlush, CmdRepartSet} |-> release_ways_o != '0);

  inval_only_in_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      icache_inval_o.valid |-> cmd_q == CmdOvlCommit);

  busy_while_running :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (cmd_state_q != CmdIdle) |-> busy_q);

  overlay_open_with_channel :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ovl_state_q == OvlRun |-> ovl_open_q);

  overlay_ends_with_one_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ovl_ended |-> $onehot(
      {
        dma_state_i.done[ovl_channel_q],
        dma_state_i.error[ovl_channel_q],
        dma_state_i.aborted[ovl_channel_q]
      }
  ));

  overlay_start_refused_only_when_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_state_q == CmdLoadStart && !dma_state_i.ovl_taken |->
      dma_state_i.busy[ovl_channel_q] || 32'(ovl_channel_q) >= Cfg.dma_channels);

  ended_with_done_rise :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_ended_o == $rose(done_q));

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
