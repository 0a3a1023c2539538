// Single-port RAM without write mask, mapped onto ASAP7 macros for synthesis.
module mz_ram_sp #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 128,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 clk_i,
    input  logic                 req_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [Width-1:0]     wdata_i,
    output logic [Width-1:0]     rdata_o
);

`ifdef MZ_ASAP7_MACROS

  // MACRO MAP
  localparam int unsigned MacroDepth = (Width == 39) ? 2048 : 256;
  localparam int unsigned NumMacros = Depth / MacroDepth;
  localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
  localparam int unsigned SelWidth = (NumMacros > 1) ? $clog2(NumMacros) : 1;

  logic [NumMacros-1:0][Width-1:0] macro_rdata;
  logic [SelWidth-1:0] select;
  logic [SelWidth-1:0] select_q;

  if (NumMacros > 1) begin : g_select
    assign select = addr_i[AddrWidth-1:MacroAddrWidth];
  end else begin : g_single
    assign select = '0;
  end

  always_ff @(posedge clk_i) begin
    if (req_i) begin
      select_q <= select;
    end
  end

  for (genvar m = 0; m < NumMacros; m++) begin : g_macro
    logic macro_req;

    assign macro_req = req_i && (select == SelWidth'(m));

    if (Width == 128) begin : g_256x128
      fakeram_256x128 u_macro (
          .clk   (clk_i),
          .ce_in (macro_req),
          .we_in (we_i),
          .addr_in(addr_i[MacroAddrWidth-1:0]),
          .wd_in (wdata_i),
          .rd_out(macro_rdata[m])
      );
    end else if (Width == 39) begin : g_2048x39
      fakeram7_2048x39 u_macro (
          .clk   (clk_i),
          .ce_in (macro_req),
          .we_in (we_i),
          .addr_in(addr_i[MacroAddrWidth-1:0]),
          .wd_in (wdata_i),
          .rd_out(macro_rdata[m])
      );
    end else if (Width == 32) begin : g_256x32
      fakeram7_256x32 u_macro (
          .clk   (clk_i),
          .ce_in (macro_req),
          .we_in (we_i),
          .addr_in(addr_i[MacroAddrWidth-1:0]),
          .wd_in (wdata_i),
          .rd_out(macro_rdata[m])
      );
    end else begin : g_unmapped
      $error("mz_ram_sp: no ASAP7 macro for this width");
    end
  end

  assign rdata_o = macro_rdata[select_q];

`else

  // SIMULATION MODEL
  logic [Width-1:0] mem[Depth];
  logic [Width-1:0] rdata_q;

  // Read data is only defined in the cycle after a read. Other cycles return
  // X so that a user that samples it late fails in simulation.
  always_ff @(posedge clk_i) begin
    if (req_i && we_i) begin
      mem[addr_i] <= wdata_i;
      rdata_q <= 'x;
    end else if (req_i) begin
      rdata_q <= mem[addr_i];
    end else begin
      rdata_q <= 'x;
    end
  end

  assign rdata_o = rdata_q;

`endif

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (Depth >= 2 && (Depth & (Depth - 1)) == 0)
    else $fatal(1, "mz_ram_sp: Depth must be a power of two");
  end

  req_addr_known :
  assert property (@(posedge clk_i) req_i |-> !$isunknown({we_i, addr_i}));
`endif

endmodule
