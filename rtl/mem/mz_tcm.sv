// Tightly coupled memories and their shared system port.
module mz_tcm
  import mz_pkg::*;
#(
    parameter mz_cfg_t Cfg = MzDefaultCfg,
    parameter type fetch_req_t = mz_fetch_req_t,
    parameter type fetch_rsp_t = mz_fetch_rsp_t,
    parameter type dtcm_req_t = mz_dtcm_req_t,
    parameter type dtcm_rsp_t = mz_dtcm_rsp_t,
    parameter type sys_req_t = mz_sys_req_t,
    parameter type sys_rsp_t = mz_sys_rsp_t
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  fetch_req_t                            fetch_req_i,
    output fetch_rsp_t                            fetch_rsp_o,
    input  dtcm_req_t        [   NumMemSlots-1:0] dtcm_req_i,
    output dtcm_rsp_t        [   NumMemSlots-1:0] dtcm_rsp_o,
    output logic             [Cfg.dtcm_banks-1:0] dtcm_sys_claim_o,
    input  sys_req_t                              sys_req_i,
    output sys_rsp_t                              sys_rsp_o,
    input  logic                                  region_set_i,
    input  logic             [RegionIdxWidth-1:0] region_set_idx_i,
    input  mz_region_state_e                      region_set_state_i,
    output mz_region_state_e [    NumRegions-1:0] region_state_o,
    input  logic             [               1:0] itcm_ways_i,
    output mz_way_ram_req_t                       region4_req_o,
    input  block_t                                region4_rdata_i,
    output mz_dtcm_write_t                        sys_write_o,
    output mz_itcm_write_t                        itcm_write_o
);

  localparam int unsigned NumBanks = Cfg.dtcm_banks;
  localparam int unsigned BankWidth = $clog2(NumBanks);
  localparam int unsigned DtcmOffsetWidth = $clog2(Cfg.dtcm_bytes);
  localparam int unsigned NumRam = Cfg.itcm_regions;
  localparam int unsigned WayLsb = 13;  // 8 KB per converted way
  localparam int unsigned ItcmRowWidth = $clog2(Cfg.itcm_region_bytes / BlockBytes);
  localparam int unsigned RowLsb = $clog2(BlockBytes);
  localparam int unsigned PairLsb = $clog2(DwordWidth / 8) + 1;
  localparam int unsigned StarveLimit = Cfg.sys_starve_limit;
  localparam int unsigned WaitWidth = $clog2(StarveLimit + 1);

  // SYSTEM PORT DECODE
  // Region 4 past the converted size is DECERR.
  mz_target_e                            sys_target;
  logic             [RegionIdxWidth-1:0] sys_region;
  logic                                  sys_itcm;
  logic                                  sys_dtcm;
  logic                                  sys_decerr;
  logic                                  sys_slverr;
  logic                                  sys_stall;
  logic                                  itcm_gnt;
  logic                                  dtcm_gnt;
  logic                                  itcm_wb_pending;
  logic                                  dtcm_wb_pending;
  mz_region_state_e [    NumRegions-1:0] region_state;

  assign sys_target = addr_target(sys_req_i.addr);
  assign sys_region = itcm_region(sys_req_i.addr);
  assign sys_itcm = (sys_target == TgtItcm) && ((sys_region < RegionIdxWidth'(NumRam)) ||
      (sys_region == RegionIdxWidth'(NumRam) && sys_req_i.addr[WayLsb+:2] < itcm_ways_i));
  assign sys_dtcm = sys_target == TgtDtcm;
  assign sys_decerr = !sys_itcm && !sys_dtcm;
  assign sys_slverr = sys_itcm && sys_req_i.we && (region_state[sys_region] != RegionLoading);

  // PORT OPEN
  // The ports open from a flop one cycle after the reset ends, so the reset
  // reaches only flop reset pins. mz_dtcm gates its core grants with the same flop.
  logic port_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_open_q <= 1'b0;
    end else begin
      port_open_q <= 1'b1;
    end
  end

  // SYSTEM GRANT
  // The system port takes nothing in the write-back cycle of its own
  // read-modify-write, so at most one system write is traced per cycle.
  assign sys_stall = !port_open_q || itcm_wb_pending || dtcm_wb_pending;

  logic sys_gnt;

  assign sys_gnt = sys_req_i.valid && !sys_stall &&
      (sys_decerr || sys_slverr || (sys_itcm && itcm_gnt) || (sys_dtcm && dtcm_gnt));

  // STARVATION BOUND
  // The wait count runs while the request is refused. The DTCM banks are
  // claimed two cycles before the bound so the core sees the claim one cycle
  // ahead from a flop.
  logic [WaitWidth-1:0] wait_q;
  logic [ NumBanks-1:0] claim_next_q;
  logic [ NumBanks-1:0] claim_now_q;
  logic [ NumBanks-1:0] sys_banks;
  logic                 sys_starved;

  always_comb begin
    sys_banks = '0;
    if (!sys_req_i.we || sys_req_i.be[7:0] != '0) begin
      sys_banks[{sys_req_i.addr[PairLsb+:BankWidth-1], 1'b0}] = 1'b1;
    end
    if (!sys_req_i.we || sys_req_i.be[15:8] != '0) begin
      sys_banks[{sys_req_i.addr[PairLsb+:BankWidth-1], 1'b1}] = 1'b1;
    end
  end

  assign sys_starved = wait_q >= WaitWidth'(StarveLimit);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
      claim_next_q <= '0;
      claim_now_q <= '0;
    end else begin
      if (sys_req_i.valid && !sys_gnt) begin
        if (!sys_starved) begin
          wait_q <= wait_q + WaitWidth'(1);
        end
      end else begin
        wait_q <= '0;
      end
      claim_next_q <= (sys_req_i.valid && !sys_gnt && sys_dtcm &&
                       wait_q == WaitWidth'(StarveLimit - 2)) ? sys_banks : '0;
      claim_now_q <= claim_next_q;
    end
  end

  assign dtcm_sys_claim_o = claim_next_q;

  // ITCM
  block_t itcm_rdata;

  mz_itcm #(
      .Cfg        (Cfg),
      .fetch_req_t(fetch_req_t),
      .fetch_rsp_t(fetch_rsp_t)
  ) u_itcm (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .fetch_req_i       (fetch_req_i),
      .fetch_rsp_o       (fetch_rsp_o),
      .sys_valid_i       (sys_req_i.valid && !sys_stall && sys_itcm && !sys_slverr),
      .sys_we_i          (sys_req_i.we),
      .sys_region_i      (sys_region),
      .sys_row_i         (sys_req_i.addr[RowLsb+:ItcmRowWidth]),
      .sys_wdata_i       (sys_req_i.wdata),
      .sys_be_i          (sys_req_i.be),
      .sys_starved_i     (sys_starved),
      .sys_gnt_o         (itcm_gnt),
      .sys_rdata_o       (itcm_rdata),
      .sys_wb_pending_o  (itcm_wb_pending),
      .region_set_i      (region_set_i),
      .region_set_idx_i  (region_set_idx_i),
      .region_set_state_i(region_set_state_i),
      .region_state_o    (region_state),
      .itcm_ways_i       (itcm_ways_i),
      .region4_req_o     (region4_req_o),
      .region4_rdata_i   (region4_rdata_i)
  );

  assign region_state_o = region_state;

  // DTCM
  block_t dtcm_rdata;

  mz_dtcm #(
      .Cfg       (Cfg),
      .dtcm_req_t(dtcm_req_t),
      .dtcm_rsp_t(dtcm_rsp_t)
  ) u_dtcm (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .port_open_i     (port_open_q),
      .core_req_i      (dtcm_req_i),
      .core_rsp_o      (dtcm_rsp_o),
      .sys_valid_i     (sys_req_i.valid && !sys_stall && sys_dtcm),
      .sys_we_i        (sys_req_i.we),
      .sys_offset_i    (sys_req_i.addr[DtcmOffsetWidth-1:0]),
      .sys_wdata_i     (sys_req_i.wdata),
      .sys_be_i        (sys_req_i.be),
      .sys_gnt_o       (dtcm_gnt),
      .sys_rdata_o     (dtcm_rdata),
      .sys_wb_pending_o(dtcm_wb_pending),
      .claim_now_i     (claim_now_q),
      .claim_next_i    (claim_next_q),
      .sys_write_o     (sys_write_o)
  );

  // ITCM WRITE TRACE
  // Traced at the grant with the request's own bytes. A read-modify-write
  // lands a cycle later, but no fetch can read a region that takes writes.
  always_comb begin
    itcm_write_o = '0;
    itcm_write_o.valid = sys_gnt && sys_req_i.we && sys_itcm && !sys_slverr;
    itcm_write_o.src = sys_req_i.src;
    itcm_write_o.addr = {sys_req_i.addr[AddrWidth-1:RowLsb], RowLsb'(0)};
    itcm_write_o.data = sys_req_i.wdata;
    itcm_write_o.be = sys_req_i.be;
  end

  // SYSTEM RESPONSE
  // Every request is answered in the cycle after its grant, so responses stay
  // in order without a queue.
  typedef enum logic [1:0] {
    RspNone,
    RspItcm,
    RspDtcm
  } rsp_src_e;

  logic         rsp_valid_q;
  rsp_src_e     rsp_src_q;
  mz_axi_resp_e rsp_resp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_src_q   <= RspNone;
      rsp_resp_q  <= AxiRespOkay;
    end else begin
      rsp_valid_q <= sys_gnt;
      if (sys_gnt) begin
        rsp_src_q  <= RspNone;
        rsp_resp_q <= AxiRespOkay;
        if (sys_decerr) begin
          rsp_resp_q <= AxiRespDecerr;
        end else if (sys_slverr) begin
          rsp_resp_q <= AxiRespSlverr;
        end else if (!sys_req_i.we) begin
          rsp_src_q <= sys_itcm ? RspItcm : RspDtcm;
        end
      end
    end
  end

  always_comb begin
    sys_rsp_o = '0;
    sys_rsp_o.gnt = sys_gnt;
    sys_rsp_o.rvalid = rsp_valid_q;
    sys_rsp_o.resp = rsp_resp_q;
    unique case (rsp_src_q)
      RspItcm: sys_rsp_o.rdata = itcm_rdata;
      RspDtcm: sys_rsp_o.rdata = dtcm_rdata;
      default: sys_rsp_o.rdata = '0;
    endcase
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (StarveLimit >= 2)
    else $fatal(1, "mz_tcm: the starvation limit must be at least 2");
  end

  sys_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sys_req_i.valid && !sys_gnt |=> sys_req_i.valid && $stable(
      sys_req_i
  ));

  sys_wait_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sys_req_i.valid && wait_q == WaitWidth'(StarveLimit) |-> sys_gnt);

  claim_only_when_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      claim_next_q != '0 |-> sys_req_i.valid || $past(
      sys_gnt, 1
  ));
`endif

endmodule
