// Host port address decode of one beat.
module mz_host_decode (
    // The offset inside a converted way never changes the target
    /* verilator lint_off UNUSEDSIGNAL */
    input  mz_pkg::addr_t                                   addr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic               [                       1:0] itcm_ways_i,
    output mz_pkg::mz_target_e                              target_o,
    output logic               [mz_pkg::RegionIdxWidth-1:0] region_o
);

  localparam int unsigned TcmBlockBits = 17;  // ITCM and DTCM are 128 KB blocks
  localparam int unsigned WayBits = 13;  // one converted way is 8 KB
  localparam int unsigned CregBlockBits = 16;

  localparam int unsigned TcmTagWidth = mz_pkg::AddrWidth - TcmBlockBits;
  localparam int unsigned CregTagWidth = mz_pkg::AddrWidth - CregBlockBits;

  logic in_itcm;
  logic in_region4;
  logic in_dtcm;
  logic in_creg;

  assign in_itcm = addr_i[mz_pkg::AddrWidth-1:TcmBlockBits] ==
      TcmTagWidth'(mz_pkg::ItcmBase >> TcmBlockBits);
  assign in_region4 = (addr_i[mz_pkg::AddrWidth-1:TcmBlockBits] ==
      TcmTagWidth'(mz_pkg::Region4Base >> TcmBlockBits)) &&
      (addr_i[TcmBlockBits-1:WayBits+2] == '0) &&
      (addr_i[WayBits+1:WayBits] < itcm_ways_i);
  assign in_dtcm = addr_i[mz_pkg::AddrWidth-1:TcmBlockBits] ==
      TcmTagWidth'(mz_pkg::DtcmBase >> TcmBlockBits);
  assign in_creg = addr_i[mz_pkg::AddrWidth-1:CregBlockBits] ==
      CregTagWidth'(mz_pkg::CregBase >> CregBlockBits);

  always_comb begin
    target_o = mz_pkg::TgtNone;
    region_o = mz_pkg::RegionIdxWidth'(mz_pkg::NumRegions);
    if (in_itcm) begin
      target_o = mz_pkg::TgtItcm;
      region_o = mz_pkg::RegionIdxWidth'(addr_i[16:15]);
    end else if (in_region4) begin
      target_o = mz_pkg::TgtItcm;
      region_o = mz_pkg::RegionIdxWidth'(4);
    end else if (in_dtcm) begin
      target_o = mz_pkg::TgtDtcm;
    end else if (in_creg) begin
      target_o = mz_pkg::TgtCreg;
    end
  end

endmodule
