// APB debug unit with run control, breakpoints and performance counters.
module mz_debug
  import mz_pkg::*;
#(
    parameter mz_cfg_t Cfg       = MzDefaultCfg,
    parameter type     apb_req_t = mz_apb_req_t,
    parameter type     apb_rsp_t = mz_apb_rsp_t,
    parameter type     sys_req_t = mz_sys_req_t,
    parameter type     sys_rsp_t = mz_sys_rsp_t
) (
    input logic clk_i,
    // Assertions also read the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,  // system reset, synchronized
    /* verilator lint_on SYNCASYNCNET */
    input logic dbg_req_ni,  // synchronized debug reset request

    // PPROT is accepted and not checked
    /* verilator lint_off UNUSEDSIGNAL */
    input  apb_req_t apb_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output apb_rsp_t apb_rsp_o,

    output sys_req_t sys_req_o,
    input  sys_rsp_t sys_rsp_i,

    output mz_dbg_req_t         core_o,
    input  mz_dbg_rsp_t         core_i,
    input  logic          [1:0] cache_miss_i,       // demand misses, I-cache and D-cache
    input  logic                icache_prefetch_i,
    output logic                perf_irq_o,
    output logic                irq_o,
    output mz_dbg_trace_t       trace_o
);

  localparam logic [11:0] RegDctrl = 12'h000;
  localparam logic [11:0] RegDstatus = 12'h004;
  localparam logic [11:0] RegDpc = 12'h008;
  localparam logic [11:0] RegRegsel = 12'h010;
  localparam logic [11:0] RegRegdata = 12'h014;
  localparam logic [11:0] RegBpFirst = 12'h020;
  localparam logic [11:0] RegWpFirst = 12'h040;
  localparam logic [11:0] RegMemAddr = 12'h080;
  localparam logic [11:0] RegMemData = 12'h084;
  localparam logic [11:0] RegPerfCtrl = 12'h0C0;
  localparam logic [11:0] RegPerfOvf = 12'h0C4;
  localparam logic [11:0] RegPerfIrqEn = 12'h0C8;
  localparam logic [11:0] RegPerfFirst = 12'h100;
  localparam word_t ImmMask = 32'hFFFF_F000;
  localparam int unsigned PerfIdxWidth = $clog2(NumPerfCounters);
  localparam logic [11:0] PerfBytes = 12'(4 * NumPerfCounters);

  // The configuration has no debug option
  mz_cfg_t unused_cfg;
  assign unused_cfg = Cfg;

  // RESET SEQUENCE
  // The synchronized request does not reset the unit directly. The unit
  // first closes the APB port and lets an accepted TCM access finish, then
  // asserts its own reset from a flop.
  typedef enum logic [1:0] {
    RstRun,
    RstDrain,
    RstHeld
  } rst_state_e;

  rst_state_e rst_state_q;
  rst_state_e rst_state_d;
  // The internal reset also disables the assertions, which Verilator counts
  // as a synchronous use. No flop takes it as data.
  /* verilator lint_off SYNCASYNCNET */
  logic internal_reset_nq;
  /* verilator lint_on SYNCASYNCNET */
  logic mem_quiet;
  logic open_port;
  logic stale_q;  // transfer open when the port closed, not yet answered
  logic stale_ok_q;  // that transfer is a write that landed before the reset

  always_comb begin
    rst_state_d = rst_state_q;
    unique case (rst_state_q)
      RstRun:   if (!dbg_req_ni) rst_state_d = RstDrain;
      RstDrain: if (mem_quiet) rst_state_d = RstHeld;
      default:  if (dbg_req_ni) rst_state_d = RstRun;
    endcase
  end

  // The reset flop is loaded from the next state and never holds its own
  // output, so the internal reset reaches only flop reset pins.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rst_state_q <= RstHeld;
      internal_reset_nq <= 1'b0;
    end else begin
      rst_state_q <= rst_state_d;
      internal_reset_nq <= rst_state_d != RstHeld;
    end
  end

  assign open_port = rst_state_q == RstRun;

  // APB DECODE
  logic [11:0] offset;
  logic access;
  logic is_bp;
  logic is_wp;
  logic is_perf;
  logic [1:0] bp_index;
  logic wp_index;
  logic [PerfIdxWidth-1:0] perf_index;
  logic known;

  assign offset = {apb_req_i.paddr[11:2], 2'b00};
  assign access = open_port && !stale_q && apb_req_i.psel && apb_req_i.penable;
  assign is_bp = offset[11:4] == RegBpFirst[11:4];
  assign is_wp = (offset[11:5] == RegWpFirst[11:5]) && (offset[3:2] != 2'd3);
  assign is_perf = (offset >= RegPerfFirst) && (offset < RegPerfFirst + PerfBytes);
  assign bp_index = offset[3:2];
  assign wp_index = offset[4];
  assign perf_index = offset[PerfIdxWidth+1:2];

  always_comb begin
    unique case (offset)
      RegDctrl, RegDstatus, RegDpc, RegRegsel, RegRegdata, RegMemAddr, RegMemData, RegPerfCtrl,
          RegPerfOvf, RegPerfIrqEn:
      known = 1'b1;
      default: known = is_bp || is_wp || is_perf;
    endcase
  end

  // STATE
  logic halt_q;
  logic breakpoint_enable_q;
  logic step_q;
  logic step_pending_q;  // step sent since the last debug reset, not yet ended
  logic monitor_irq_q;  // DCTRL.IRQ or a watchpoint set to interrupt
  mz_dbg_cause_e cause_q;
  logic [7:0] register_select_q;
  mz_dbg_bp_t [NumBreakpoints-1:0] bp_q;
  mz_dbg_wp_t [NumWatchpoints-1:0] wp_q;
  addr_t mem_addr_q;
  logic mem_err_q;
  logic perf_en_q;
  logic [NumPerfCounters-1:0] perf_ovf_q;
  logic [NumPerfCounters-1:0] perf_irq_en_q;
  word_t [NumPerfCounters-1:0] perf_q;

  // REGISTER SELECT
  // REGSEL numbers data registers from 0, immediate registers from 32 and
  // control registers from 64.
  logic register_select_ok;
  mz_dbg_reg_kind_e register_select_kind;
  logic [CrIdxWidth-1:0] register_select_idx;

  always_comb begin
    register_select_ok   = 1'b1;
    register_select_kind = DbgRegData;
    register_select_idx  = register_select_q[CrIdxWidth-1:0];
    if (register_select_q < 8'd32) begin
      register_select_kind = DbgRegData;
    end else if (register_select_q < 8'd36) begin
      register_select_kind = DbgRegImm;
      register_select_idx  = CrIdxWidth'(register_select_q[1:0]);
    end else if (register_select_q >= 8'd64 && register_select_q < 8'd128) begin
      register_select_kind = DbgRegCr;
    end else begin
      register_select_ok = 1'b0;
    end
  end

  // CORE REGISTER ACCESS
  // DPC writes and REGDATA go to the core while it is halted, and the APB
  // transfer waits for the answer.
  typedef enum logic [1:0] {
    CoreIdle,
    CoreBusy,
    CoreDone
  } core_state_e;

  core_state_e core_state_q;
  logic core_start;
  logic core_req_we;
  mz_dbg_reg_kind_e core_req_kind;
  logic [CrIdxWidth-1:0] core_req_idx;
  word_t core_req_wdata;
  word_t core_rdata_q;
  logic core_err_q;
  logic is_core_reg;

  assign is_core_reg = (offset == RegRegdata) || (offset == RegDpc && apb_req_i.pwrite);
  assign core_start = access && is_core_reg && (core_state_q == CoreIdle) && core_i.halted &&
      (offset == RegDpc || register_select_ok) && (!apb_req_i.pwrite || apb_req_i.pstrb == 4'hF);

  // TCM ACCESS
  typedef enum logic [1:0] {
    MemIdle,
    MemReq,
    MemWait,
    MemDone
  } mem_state_e;

  mem_state_e mem_state_q;
  logic mem_start;
  logic mem_in_tcm;
  word_t mem_rdata_q;
  logic mem_fail_q;
  mz_target_e mem_target;

  assign mem_target = addr_target(mem_addr_q);
  assign mem_in_tcm = (mem_target == TgtItcm) || (mem_target == TgtDtcm);
  assign mem_start = access && (offset == RegMemData) && (mem_state_q == MemIdle) &&
      (!apb_req_i.pwrite || apb_req_i.pstrb == 4'hF);
  assign mem_quiet = (mem_state_q == MemIdle) || (mem_state_q == MemDone);

  // APB RESPONSE
  logic  ready;
  logic  err;
  word_t rdata;
  logic  done;
  logic  stale_answer;

  always_comb begin
    ready = 1'b1;
    err   = !known || (apb_req_i.pwrite && apb_req_i.pstrb != 4'hF);
    if (!err && offset == RegMemData) begin
      ready = mem_state_q == MemDone;
      err   = mem_fail_q;
    end else if (!err && is_core_reg) begin
      if (!core_i.halted && core_state_q != CoreDone) begin
        err = 1'b1;
      end else if (offset == RegRegdata && !register_select_ok) begin
        err = 1'b1;
      end else begin
        ready = core_state_q == CoreDone;
        err   = core_err_q;
      end
    end
  end

  always_comb begin
    rdata = '0;
    if (is_bp) begin
      rdata = {bp_q[bp_index].addr, 1'b0, bp_q[bp_index].enable};
    end else if (is_wp) begin
      unique case (offset[3:2])
        2'd0: rdata = wp_q[wp_index].addr;
        2'd1: rdata = wp_q[wp_index].mask;
        default: rdata = {29'b0, wp_q[wp_index].irq, wp_q[wp_index].write, wp_q[wp_index].read};
      endcase
    end else if (is_perf) begin
      rdata = perf_q[perf_index];
    end else begin
      unique case (offset)
        RegDctrl: rdata = {23'b0, breakpoint_enable_q, 8'b0};
        RegDstatus: rdata = {25'b0, cause_q, 1'b0, mem_err_q, core_i.running, core_i.halted};
        RegDpc: rdata = core_i.pc;
        RegRegsel: rdata = {24'b0, register_select_q};
        RegRegdata: rdata = core_rdata_q;
        RegMemAddr: rdata = mem_addr_q;
        RegMemData: rdata = mem_rdata_q;
        RegPerfCtrl: rdata = {31'b0, perf_en_q};
        RegPerfOvf: rdata = word_t'(perf_ovf_q);
        RegPerfIrqEn: rdata = word_t'(perf_irq_en_q);
        default: rdata = '0;
      endcase
    end
  end

  assign done = access && ready;
  assign stale_answer = open_port && stale_q && apb_req_i.psel && apb_req_i.penable;

  always_comb begin
    apb_rsp_o = '0;
    apb_rsp_o.pready = open_port && (stale_q || ready);
    apb_rsp_o.prdata = (done && !apb_req_i.pwrite) ? rdata : '0;
    apb_rsp_o.pslverr = (done && err) || (stale_answer && !stale_ok_q);
  end

  // TRANSFER OPEN ACROSS THE RESET
  // Never take a transfer that was open when the port closed, because the
  // registers it was written against are reset. Answer it once after the reset,
  // without PSLVERR only for a write that landed. These flops take the system
  // reset only, so that they keep the transfer through the debug reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_q <= 1'b0;
      stale_ok_q <= 1'b0;
    end else begin
      unique case (rst_state_q)
        RstRun: begin
          stale_q <= rst_state_d == RstDrain && apb_req_i.psel
              && !(apb_req_i.penable && apb_rsp_o.pready);
        end
        RstDrain: begin
          stale_q <= stale_q && apb_req_i.psel && apb_req_i.penable;
          stale_ok_q <= apb_req_i.pwrite && (
              (offset == RegMemData && mem_state_q == MemDone && !mem_fail_q) ||
              (is_core_reg && core_state_q == CoreDone && !core_err_q));
        end
        default: stale_q <= stale_q && apb_req_i.psel && apb_req_i.penable;
      endcase
    end
  end

  // REGISTER WRITES
  logic  write;
  word_t wdata;
  logic  event_taken;

  assign write = done && !err && apb_req_i.pwrite;
  assign wdata = apb_req_i.pwdata;

  // The core keeps a running step through the debug reset. Ignore the end of
  // a step sent before the reset, or it sets the cleared halt request again
  // and the core stays halted.
  assign event_taken = core_i.event_valid && (halt_q || step_pending_q ||
      core_i.event_cause != DbgCauseStep);

  function automatic logic write_to(input logic [11:0] target);
    return offset == target;
  endfunction

  always_ff @(posedge clk_i or negedge internal_reset_nq) begin
    if (!internal_reset_nq) begin
      halt_q <= 1'b0;
      breakpoint_enable_q <= 1'b0;
      step_q <= 1'b0;
      step_pending_q <= 1'b0;
      monitor_irq_q <= 1'b0;
      cause_q <= DbgCauseNone;
      register_select_q <= '0;
      bp_q <= '0;
      wp_q <= '0;
      mem_err_q <= 1'b0;
      perf_irq_en_q <= '0;
    end else begin
      step_q <= 1'b0;
      if (core_o.step) step_pending_q <= 1'b1;
      else if (core_i.event_valid) step_pending_q <= 1'b0;
      if (event_taken) begin
        halt_q  <= 1'b1;
        cause_q <= core_i.event_cause;
      end
      if (write && write_to(RegDctrl)) begin
        breakpoint_enable_q <= wdata[8];
        if (wdata[0]) begin
          halt_q <= 1'b1;
        end else if (wdata[1]) begin
          halt_q <= 1'b0;
        end
        step_q <= wdata[2] && !wdata[0] && !wdata[1] && core_i.halted;
      end
      monitor_irq_q <= (write && write_to(RegDctrl) && wdata[3]) || core_i.wp_irq;
      if (write && write_to(RegDstatus) && wdata[2]) mem_err_q <= 1'b0;
      if (mem_state_q == MemDone && done && mem_fail_q) mem_err_q <= 1'b1;
      if (write && write_to(RegRegsel)) register_select_q <= wdata[7:0];
      if (write && is_bp) bp_q[bp_index] <= '{enable: wdata[0], addr: wdata[AddrWidth-1:2]};
      if (write && is_wp) begin
        unique case (offset[3:2])
          2'd0: wp_q[wp_index].addr <= wdata;
          2'd1: wp_q[wp_index].mask <= wdata;
          default: begin
            wp_q[wp_index].read  <= wdata[0];
            wp_q[wp_index].write <= wdata[1];
            wp_q[wp_index].irq   <= wdata[2];
          end
        endcase
      end
      if (write && write_to(RegPerfIrqEn)) perf_irq_en_q <= wdata[NumPerfCounters-1:0];
    end
  end

  // CORE REQUEST
  always_ff @(posedge clk_i or negedge internal_reset_nq) begin
    if (!internal_reset_nq) begin
      core_state_q <= CoreIdle;
      core_req_we <= 1'b0;
      core_req_kind <= DbgRegData;
      core_req_idx <= '0;
      core_req_wdata <= '0;
      core_rdata_q <= '0;
      core_err_q <= 1'b0;
    end else begin
      unique case (core_state_q)
        CoreIdle: begin
          if (core_start) begin
            core_state_q <= CoreBusy;
            core_req_we <= apb_req_i.pwrite;
            core_req_kind <= (offset == RegDpc) ? DbgRegPc : register_select_kind;
            core_req_idx <= register_select_idx;
            core_req_wdata <= wdata;
          end
        end
        CoreBusy: begin
          if (core_i.reg_ready) begin
            core_state_q <= CoreDone;
            core_rdata_q <= core_i.reg_rdata;
            core_err_q   <= core_i.reg_err;
          end
        end
        default: if (done) core_state_q <= CoreIdle;
      endcase
    end
  end

  // TCM REQUEST
  // A 32-bit word goes to its lane of the 16-byte system-port row.
  logic [1:0] mem_lane;

  assign mem_lane = mem_addr_q[3:2];

  always_ff @(posedge clk_i or negedge internal_reset_nq) begin
    if (!internal_reset_nq) begin
      mem_state_q <= MemIdle;
      mem_addr_q  <= '0;
      mem_rdata_q <= '0;
      mem_fail_q  <= 1'b0;
      sys_req_o   <= '0;
    end else begin
      unique case (mem_state_q)
        MemIdle: begin
          if (mem_start && !mem_in_tcm) begin
            mem_state_q <= MemDone;
            mem_fail_q  <= 1'b1;
          end else if (mem_start) begin
            mem_state_q <= MemReq;
            sys_req_o.valid <= 1'b1;
            sys_req_o.we <= apb_req_i.pwrite;
            sys_req_o.src <= SysSrcDebug;
            sys_req_o.addr <= {mem_addr_q[AddrWidth-1:4], 4'b0000};
            sys_req_o.wdata <= {4{wdata}};
            sys_req_o.be <= apb_req_i.pwrite ? 16'(16'hF << (4 * mem_lane)) : '0;
          end
        end
        MemReq: begin
          if (sys_rsp_i.gnt) begin
            sys_req_o.valid <= 1'b0;
            mem_state_q <= MemWait;
          end
        end
        MemWait: begin
          if (sys_rsp_i.rvalid) begin
            mem_state_q <= MemDone;
            mem_rdata_q <= sys_rsp_i.rdata[32*mem_lane+:32];
            mem_fail_q  <= sys_rsp_i.resp != AxiRespOkay;
          end
        end
        default: begin
          if (done) begin
            mem_state_q <= MemIdle;
            mem_fail_q  <= 1'b0;
            mem_addr_q  <= mem_addr_q + 32'd4;
          end
        end
      endcase
      if (write && write_to(RegMemAddr)) mem_addr_q <= {wdata[AddrWidth-1:2], 2'b00};
    end
  end

  // PERFORMANCE COUNTERS
  logic [NumPerfCounters-1:0] perf_event;
  logic [NumPerfCounters-1:0] perf_wrap;

  assign perf_event = {
    icache_prefetch_i,
    core_i.perf_trap,
    cache_miss_i[1],
    cache_miss_i[0],
    core_i.perf_stall_fetch,
    core_i.perf_stall_lsu,
    core_i.perf_stall_operand,
    core_i.perf_bundle,
    core_i.running && !core_i.halted
  };

  always_comb begin
    for (int c = 0; c < NumPerfCounters; c++) begin
      perf_wrap[c] = perf_en_q && perf_event[c] && (perf_q[c] == '1);
    end
  end

  always_ff @(posedge clk_i or negedge internal_reset_nq) begin
    if (!internal_reset_nq) begin
      perf_en_q <= 1'b0;
      perf_ovf_q <= '0;
      perf_q <= '0;
    end else begin
      for (int c = 0; c < NumPerfCounters; c++) begin
        if (write && is_perf && perf_index == PerfIdxWidth'(c)) begin
          perf_q[c] <= wdata;
        end else if (write && write_to(RegPerfCtrl) && wdata[1]) begin
          perf_q[c] <= '0;
        end else if (perf_en_q && perf_event[c]) begin
          perf_q[c] <= perf_q[c] + 32'd1;
        end
      end
      if (write && write_to(RegPerfCtrl)) perf_en_q <= wdata[0];
      perf_ovf_q <= (perf_ovf_q & ~((write && write_to(
          RegPerfOvf
      )) ? wdata[NumPerfCounters-1:0] : '0)) | perf_wrap;
    end
  end

  assign perf_irq_o = (perf_ovf_q & perf_irq_en_q) != '0;
  assign irq_o = monitor_irq_q;

  // CORE CONTROLS
  // Every control is dropped while the unit drains for its reset, so a halted
  // core resumes.
  always_comb begin
    core_o = '0;
    if (open_port) begin
      core_o.halt = halt_q;
      core_o.step = step_q;
      core_o.bkpt_en = breakpoint_enable_q;
      core_o.bp = bp_q;
      core_o.wp = wp_q;
      core_o.reg_valid = core_state_q == CoreBusy;
      core_o.reg_we = core_req_we;
      core_o.reg_kind = core_req_kind;
      core_o.reg_idx = core_req_idx;
      core_o.reg_wdata = core_req_wdata;
    end
  end

  // TRACE
  // A debugger write reaches the model with the value the core keeps.
  always_ff @(posedge clk_i or negedge internal_reset_nq) begin
    if (!internal_reset_nq) begin
      trace_o <= '0;
    end else begin
      trace_o <= '0;
      if (core_state_q == CoreBusy && core_i.reg_ready && core_req_we && !core_i.reg_err) begin
        trace_o.valid <= 1'b1;
        trace_o.kind  <= core_req_kind;
        trace_o.idx   <= core_req_idx;
        unique case (core_req_kind)
          DbgRegPc:  trace_o.data <= {core_req_wdata[AddrWidth-1:2], 2'b00};
          DbgRegImm: trace_o.data <= core_req_wdata & ImmMask;
          default:   trace_o.data <= core_i.reg_rdata;
        endcase
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  sys_request_held :
  assert property (@(posedge clk_i) disable iff (!internal_reset_nq)
      sys_req_o.valid && !sys_rsp_i.gnt |=> sys_req_o.valid && $stable(
      sys_req_o
  ));

  no_response_unasked :
  assert property (@(posedge clk_i) disable iff (!internal_reset_nq)
      sys_rsp_i.rvalid && sys_req_o.src == SysSrcDebug |-> mem_state_q inside {MemReq, MemWait});

  closed_during_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !open_port |-> !apb_rsp_o.pready);

  reset_after_drain :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      $fell(internal_reset_nq) |-> $past(mem_quiet));

  // Reset held from time 0 gives the flops no reset edge before the first
  // clock, so the check also waits for rst_ni.
  step_only_halted :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !internal_reset_nq)
      core_o.step |-> core_i.halted);

  // Watchpoint hits in back-to-back bundles may hold the output high
  monitor_irq_single :
  assert property (@(posedge clk_i) disable iff (!internal_reset_nq)
      irq_o && !core_i.wp_irq |=> !irq_o);

  // The end of a step sent before the last debug reset sets no halt request
  halt_set_by_write_or_own_event :
  assert property (@(posedge clk_i) disable iff (!internal_reset_nq)
      $rose(halt_q) |-> $past(write && offset == RegDctrl && wdata[0])
      || $past(core_i.event_valid && (step_pending_q || core_i.event_cause != DbgCauseStep)));

  open_transfer_from_before_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      $rose(stale_q) |-> $past(open_port) && !open_port);

  open_transfer_never_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stale_q |-> !mem_start && !core_start && !write && !done);

  open_transfer_answered_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stale_answer |-> apb_rsp_o.pready ##1 !stale_q);
`endif

endmodule
