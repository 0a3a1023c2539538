// AXI4 protocol rules on a 128-bit master port, as the memory model sees them.
module mz_axi_check
  import mz_pkg::*;
  import mz_tb_pkg::*;
#(
    parameter string Name = "mem",
    parameter int unsigned IdFirst = 0,
    parameter int unsigned IdLast = 15
) (
    input logic           clk_i,
    input logic           rst_ni,
    input mz_axi128_req_t req_i,
    input mz_axi128_rsp_t rsp_i
);

  // PREVIOUS CYCLE
  mz_axi128_req_t last_req;
  mz_axi128_rsp_t last_rsp;
  bit last_valid = 0;

  function automatic void check_ax(string channel, mz_axi128_ax_t ax);
    int unsigned bytes = 1 << ax.size;
    int unsigned last_byte = (ax.addr & ~(bytes - 1)) + bytes * (ax.len + 1) - 1;
    if (ax.id < IdFirst || ax.id > IdLast)
      fail($sformatf("port=%s field=%sID expected=%0d..%0d seen=%0d", Name, channel, IdFirst, IdLast, ax.id));
    if (ax.size > 4) fail($sformatf("port=%s field=%sSIZE expected<=4 seen=%0d", Name, channel, ax.size));
    if (ax.addr < DramBase)
      fail($sformatf("port=%s field=%sADDR expected=DRAM seen=%08h", Name, channel, ax.addr));
    case (ax.burst)
      AxiBurstIncr: begin
        if ((ax.addr >> 12) != (last_byte >> 12))
          fail($sformatf("port=%s field=%sADDR addr=%08h len=%0d size=%0d crosses a 4 KB boundary", Name, channel,
                         ax.addr, ax.len, ax.size));
      end
      AxiBurstWrap: begin
        if (!(ax.len inside {1, 3, 7, 15}))
          fail($sformatf("port=%s field=%sLEN expected=1,3,7,15 for WRAP seen=%0d", Name, channel, ax.len));
        if ((ax.addr & (bytes - 1)) != 0)
          fail($sformatf("port=%s field=%sADDR expected=aligned WRAP seen=%08h", Name, channel, ax.addr));
      end
      AxiBurstFixed: begin
        if (ax.len > 15) fail($sformatf("port=%s field=%sLEN expected<=15 for FIXED seen=%0d", Name, channel, ax.len));
      end
      default: fail($sformatf("port=%s field=%sBURST seen=reserved", Name, channel));
    endcase
  endfunction

  // A read of the cache master may not cover a line that the test declares refused. The
  // check is made when the AR is first presented, because the interconnect sees it from then on.
  function automatic void check_refused(mz_axi128_ax_t ax);
    int unsigned beat = 1 << ax.size;
    int unsigned bytes = beat * (ax.len + 1);
    int unsigned first = ax.burst == AxiBurstWrap ? ax.addr & ~(bytes - 1) : ax.addr;
    int unsigned last = ax.burst == AxiBurstFixed ? (ax.addr & ~(beat - 1)) + beat - 1
                      : ax.burst == AxiBurstWrap ? first + bytes - 1 : (ax.addr & ~(beat - 1)) + bytes - 1;
    for (longint unsigned line = first & ~32'h3f; line <= last; line += 64)
      if (refused_line(int'(line)))
        fail($sformatf("port=%s field=ARADDR addr=%08h id=%0d line=%08h expected=no read of a refused line seen=read",
                       Name, ax.addr, ax.id, line));
  endfunction

  // Stable valid and payload
  always @(negedge clk_i) begin
    if (!rst_ni) last_valid = 0;
    else begin
      if (last_valid) begin
        if (last_req.aw_valid && !last_rsp.aw_ready && (!req_i.aw_valid || req_i.aw != last_req.aw))
          fail($sformatf("port=%s field=AWVALID expected=held seen=dropped or changed", Name));
        if (last_req.w_valid && !last_rsp.w_ready && (!req_i.w_valid || req_i.w != last_req.w))
          fail($sformatf("port=%s field=WVALID expected=held seen=dropped or changed", Name));
        if (last_req.ar_valid && !last_rsp.ar_ready && (!req_i.ar_valid || req_i.ar != last_req.ar))
          fail($sformatf("port=%s field=ARVALID expected=held seen=dropped or changed", Name));
      end
      if (req_i.aw_valid && (!last_valid || !last_req.aw_valid || last_rsp.aw_ready)) check_ax("AW", req_i.aw);
      if (req_i.ar_valid && (!last_valid || !last_req.ar_valid || last_rsp.ar_ready)) begin
        check_ax("AR", req_i.ar);
        if (Name == "cache") check_refused(req_i.ar);
      end
      last_req = req_i;
      last_rsp = rsp_i;
      last_valid = 1;
    end
  end

  // Responses against open requests
  int unsigned reads_open[int unsigned];
  int unsigned writes_open[int unsigned];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_open.delete();
      writes_open.delete();
    end else begin
      if (req_i.ar_valid && rsp_i.ar_ready)
        reads_open[req_i.ar.id] = reads_open.exists(req_i.ar.id) ? reads_open[req_i.ar.id] + 1 : 1;
      if (req_i.aw_valid && rsp_i.aw_ready)
        writes_open[req_i.aw.id] = writes_open.exists(req_i.aw.id) ? writes_open[req_i.aw.id] + 1 : 1;
      if (rsp_i.r_valid && req_i.r_ready && rsp_i.r.last) begin
        if (!reads_open.exists(rsp_i.r.id) || reads_open[rsp_i.r.id] == 0)
          fail($sformatf("port=%s field=RID seen=%0d with no read open", Name, rsp_i.r.id));
        else reads_open[rsp_i.r.id]--;
      end
      if (rsp_i.b_valid && req_i.b_ready) begin
        if (!writes_open.exists(rsp_i.b.id) || writes_open[rsp_i.b.id] == 0)
          fail($sformatf("port=%s field=BID seen=%0d with no write open", Name, rsp_i.b.id));
        else writes_open[rsp_i.b.id]--;
      end
    end
  end

endmodule
