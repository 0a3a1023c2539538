// ITCM regions with their fetch and system ports.
module mz_itcm
  import mz_pkg::*;
#(
    parameter mz_cfg_t Cfg = MzDefaultCfg,
    parameter type fetch_req_t = mz_fetch_req_t,
    parameter type fetch_rsp_t = mz_fetch_rsp_t,
    localparam int unsigned NumRam = Cfg.itcm_regions,
    localparam int unsigned RamSelWidth = RegionIdxWidth,
    localparam int unsigned Depth = Cfg.itcm_region_bytes / BlockBytes,
    localparam int unsigned RowWidth = $clog2(Depth)
) (
    input  logic                                  clk_i,
    // Assertions also read the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Fetch port
    input  fetch_req_t                            fetch_req_i,
    output fetch_rsp_t                            fetch_rsp_o,
    // System port, already decoded to a region with storage
    input  logic                                  sys_valid_i,
    input  logic                                  sys_we_i,
    input  logic             [   RamSelWidth-1:0] sys_region_i,
    input  logic             [      RowWidth-1:0] sys_row_i,
    input  block_t                                sys_wdata_i,
    input  logic             [    BlockBytes-1:0] sys_be_i,
    input  logic                                  sys_starved_i,
    output logic                                  sys_gnt_o,
    output block_t                                sys_rdata_o,
    output logic                                  sys_wb_pending_o,
    // Region states
    input  logic                                  region_set_i,
    input  logic             [RegionIdxWidth-1:0] region_set_idx_i,
    input  mz_region_state_e                      region_set_state_i,
    output mz_region_state_e [    NumRegions-1:0] region_state_o,
    // Region 4 storage in the I-cache ways
    input  logic             [               1:0] itcm_ways_i,
    output mz_way_ram_req_t                       region4_req_o,
    input  block_t                                region4_rdata_i
);

  localparam int unsigned RowLsb = $clog2(BlockBytes);
  localparam int unsigned Region4 = NumRam;
  localparam int unsigned WayLsb = 13;  // 8 KB per converted way

  typedef logic [RamSelWidth-1:0] ram_sel_t;
  typedef logic [RowWidth-1:0] row_t;

  // REGION STATES
  mz_region_state_e [NumRegions-1:0] state_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= {NumRegions{RegionLoading}};
    end else if (region_set_i && region_set_idx_i < RegionIdxWidth'(NumRegions)) begin
      state_q[region_set_idx_i] <= region_set_state_i;
    end
  end

  assign region_state_o = state_q;

  // FETCH DECODE
  // Only a LIVE region with storage is read. Any other fetch is answered
  // with live clear and no RAM access, so it never competes with the system port.
  logic     [RegionIdxWidth-1:0] fetch_region;
  ram_sel_t                      fetch_ram;
  logic                          fetch_read;

  assign fetch_region = itcm_region(fetch_req_i.addr);
  assign fetch_ram = fetch_region;
  assign fetch_read = fetch_req_i.valid && (fetch_region <= RegionIdxWidth'(Region4)) &&
      (fetch_region != RegionIdxWidth'(Region4) ||
       fetch_req_i.addr[WayLsb+:2] < itcm_ways_i) &&
      (state_q[fetch_region] == RegionLive);

  // ARBITRATION
  logic                      wb_valid_q;
  ram_sel_t                  wb_ram_q;
  row_t                      wb_row_q;
  block_t                    wb_data_q;
  logic     [BlockBytes-1:0] wb_be_q;
  logic                      sys_rmw;
  logic                      fetch_gnt;

  assign sys_rmw = sys_we_i && (sys_be_i != '1);

  // Fetch beats a system read on its region until the read has waited out
  // its bound. Writes only reach LOADING regions, which fetch never reads.
  assign sys_gnt_o = sys_valid_i && !wb_valid_q &&
      !(fetch_read && fetch_ram == sys_region_i && !sys_starved_i);
  assign fetch_gnt = fetch_read && !(wb_valid_q && wb_ram_q == fetch_ram) &&
      !(sys_gnt_o && sys_region_i == fetch_ram);

  // REGION RAMS
  block_t [NumRam:0] ram_rdata;
  block_t            merged;

  always_comb begin
    for (int b = 0; b < BlockBytes; b++) begin
      merged[b*8+:8] = wb_be_q[b] ? wb_data_q[b*8+:8] : ram_rdata[wb_ram_q][b*8+:8];
    end
  end

  for (genvar r = 0; r <= NumRam; r++) begin : g_region
    logic   ram_req;
    logic   ram_we;
    row_t   ram_addr;
    block_t ram_wdata;

    always_comb begin
      ram_req = 1'b0;
      ram_we = 1'b0;
      ram_addr = fetch_req_i.addr[RowLsb+:RowWidth];
      ram_wdata = sys_wdata_i;
      if (wb_valid_q && wb_ram_q == ram_sel_t'(r)) begin
        ram_req = 1'b1;
        ram_we = 1'b1;
        ram_addr = wb_row_q;
        ram_wdata = merged;
      end else if (sys_gnt_o && sys_region_i == ram_sel_t'(r)) begin
        ram_req  = 1'b1;
        ram_we   = sys_we_i && !sys_rmw;
        ram_addr = sys_row_i;
      end else if (fetch_gnt && fetch_ram == ram_sel_t'(r)) begin
        ram_req = 1'b1;
      end
    end

    // Region 4 reaches the RAMs of the converted I-cache ways, which answer
    // one cycle after the request like a region RAM.
    if (r == Region4) begin : g_ways
      always_comb begin
        region4_req_o = '0;
        region4_req_o.valid = ram_req;
        region4_req_o.we = ram_we;
        region4_req_o.offset = ram_addr;
        region4_req_o.wdata = ram_wdata;
      end

      assign ram_rdata[r] = region4_rdata_i;
    end else begin : g_ram
      mz_ram_sp #(
          .Depth(Depth),
          .Width(BlockWidth)
      ) u_ram (
          .clk_i  (clk_i),
          .req_i  (ram_req),
          .we_i   (ram_we),
          .addr_i (ram_addr),
          .wdata_i(ram_wdata),
          .rdata_o(ram_rdata[r])
      );
    end
  end

  // PARTIAL WRITE-BACK
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_valid_q <= 1'b0;
    end else begin
      wb_valid_q <= sys_gnt_o && sys_rmw;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sys_gnt_o && sys_rmw) begin
      wb_ram_q  <= sys_region_i;
      wb_row_q  <= sys_row_i;
      wb_data_q <= sys_wdata_i;
      wb_be_q   <= sys_be_i;
    end
  end

  assign sys_wb_pending_o = wb_valid_q;

  // RESPONSES
  logic     fetch_valid_q;
  logic     fetch_live_q;
  ram_sel_t fetch_ram_q;
  ram_sel_t sys_ram_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_valid_q <= 1'b0;
      fetch_live_q <= 1'b0;
      fetch_ram_q <= '0;
      sys_ram_q <= '0;
    end else begin
      fetch_valid_q <= fetch_req_i.valid && !(fetch_read && !fetch_gnt);
      fetch_live_q  <= fetch_gnt;
      if (fetch_gnt) begin
        fetch_ram_q <= fetch_ram;
      end
      if (sys_gnt_o) begin
        sys_ram_q <= sys_region_i;
      end
    end
  end

  always_comb begin
    fetch_rsp_o = '0;
    fetch_rsp_o.valid = fetch_valid_q;
    fetch_rsp_o.live = fetch_live_q;
    fetch_rsp_o.data = fetch_live_q ? ram_rdata[fetch_ram_q] : '0;
  end

  assign sys_rdata_o = ram_rdata[sys_ram_q];

  // ASSERTIONS
`ifndef SYNTHESIS
  sys_write_only_loading :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sys_gnt_o && sys_we_i |-> state_q[sys_region_i] == RegionLoading);

  starved_read_wins :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sys_valid_i && sys_starved_i && !wb_valid_q |-> sys_gnt_o);

  fetch_never_reads_loading :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_gnt |-> state_q[fetch_ram] == RegionLive);
`endif

endmodule
