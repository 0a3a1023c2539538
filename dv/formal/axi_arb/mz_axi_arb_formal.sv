// Checks ownership, forwarding, waiting and read-after-write order of mz_axi_arb.
module mz_axi_arb_formal
  import mz_pkg::*;
#(
    parameter int unsigned WQueueDepth = 4,
    parameter int unsigned NumTracked = 4,
    parameter int unsigned DataBits = 8,  // W data bits driven, the rest are zero
    parameter int unsigned StimulusWidth = 96
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic [StimulusWidth-1:0] stimulus_i,
    output logic                     checked_o
);

  localparam int unsigned NumClients = 2;
  localparam int unsigned IcacheClient = 0;
  localparam int unsigned DcacheClient = 1;
  localparam int unsigned ClientIdBit = AxiMstIdWidth - 1;
  localparam int unsigned PrefetchIdBit = 2;
  localparam int unsigned LineOffsetWidth = 6;
  localparam int unsigned NumWriteIds = 4;  // ID bits 3 and 0 of a write
  localparam int unsigned OwnerDepth = 8;
  localparam int unsigned OpenWidth = 4;

  typedef mz_axi128_ax_t ax_t;
  typedef mz_axi128_w_t w_t;
  typedef logic [AddrWidth-LineOffsetWidth-1:0] line_t;
  typedef logic [OpenWidth-1:0] open_t;

  // STIMULUS FIELDS
  localparam int unsigned ArBit = 0;  // 12 bits per client
  localparam int unsigned AwBit = 24;  // 11 bits per client
  localparam int unsigned WBit = 46;  // 4 bits per client plus data
  localparam int unsigned ReadyBit = WBit + NumClients * (4 + DataBits);
  localparam int unsigned BBit = ReadyBit + 3;
  localparam int unsigned WatchBit = BBit + 4;
  localparam int unsigned UsedBits = WatchBit + 1;

  if (UsedBits > StimulusWidth) begin : g_width_check
    $error("mz_axi_arb_formal: StimulusWidth is too small");
  end

  mz_axi128_req_t [NumClients-1:0] client_req;
  mz_axi128_rsp_t [NumClients-1:0] client_rsp;
  mz_axi128_req_t                  master_req;
  mz_axi128_rsp_t                  master_rsp;

  mz_axi_arb #(
      .axi_req_t  (mz_axi128_req_t),
      .axi_rsp_t  (mz_axi128_rsp_t),
      .WQueueDepth(WQueueDepth),
      .NumTracked (NumTracked)
  ) u_arb (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .client_req_i(client_req),
      .client_rsp_o(client_rsp),
      .master_req_o(master_req),
      .master_rsp_i(master_rsp)
  );

  // CLIENT REQUESTS
  // Every valid is held with its payload until its handshake, as AXI asks.
  // The I-cache reads one line as a WRAP burst of four blocks. Writes use
  // IDs with bits 2 and 1 clear, so that four write IDs are followed.
  ax_t  [NumClients-1:0] ar_new;
  ax_t  [NumClients-1:0] aw_new;
  w_t   [NumClients-1:0] w_new;
  logic [NumClients-1:0] ar_hold_q;
  logic [NumClients-1:0] aw_hold_q;
  logic [NumClients-1:0] w_hold_q;
  ax_t  [NumClients-1:0] ar_held_q;
  ax_t  [NumClients-1:0] aw_held_q;
  w_t   [NumClients-1:0] w_held_q;
  logic [NumClients-1:0] ar_fire;
  logic [NumClients-1:0] aw_fire;

  always_comb begin
    for (int c = 0; c < NumClients; c++) begin
      logic [11:0] ar_bits;
      logic [10:0] aw_bits;
      ar_bits = stimulus_i[ArBit+12*c+:12];
      aw_bits = stimulus_i[AwBit+11*c+:11];

      ar_new[c] = '0;
      ar_new[c].id = {1'(c), ar_bits[3:1]};
      ar_new[c].addr[8:4] = ar_bits[8:4];
      ar_new[c].size = 3'd4;
      if (c == IcacheClient) begin
        ar_new[c].len   = 8'd3;
        ar_new[c].burst = AxiBurstWrap;
        ar_new[c].cache = 4'b0011;
        ar_new[c].prot  = 3'b100;
      end else begin
        ar_new[c].len   = {6'd0, ar_bits[10], ar_bits[9] | ar_bits[11]};
        ar_new[c].burst = ar_bits[11] ? AxiBurstWrap : AxiBurstIncr;
      end

      aw_new[c] = '0;
      aw_new[c].id = {1'(c), 2'b00, aw_bits[1]};
      aw_new[c].addr[8:4] = aw_bits[6:2];
      aw_new[c].size = 3'd4;
      aw_new[c].len = {6'd0, aw_bits[8], aw_bits[7] | aw_bits[9]};
      aw_new[c].burst = aw_bits[9] ? AxiBurstWrap : AxiBurstIncr;
      aw_new[c].cache = {3'b000, aw_bits[10]};

      w_new[c] = '0;
      w_new[c].data[DataBits-1:0] = stimulus_i[WBit+c*(4+DataBits)+4+:DataBits];
      w_new[c].strb[1:0] = stimulus_i[WBit+c*(4+DataBits)+1+:2];
      w_new[c].last = stimulus_i[WBit+c*(4+DataBits)+3];

      client_req[c] = '0;
      client_req[c].ar_valid = ar_hold_q[c] || ar_bits[0];
      client_req[c].ar = ar_hold_q[c] ? ar_held_q[c] : ar_new[c];
      client_req[c].aw_valid = aw_hold_q[c] || aw_bits[0];
      client_req[c].aw = aw_hold_q[c] ? aw_held_q[c] : aw_new[c];
      client_req[c].w_valid = w_hold_q[c] || stimulus_i[WBit+c*(4+DataBits)];
      client_req[c].w = w_hold_q[c] ? w_held_q[c] : w_new[c];
      client_req[c].b_ready = stimulus_i[BBit+2+c];
      client_req[c].r_ready = 1'b1;
    end
  end

  for (genvar c = 0; c < NumClients; c++) begin : g_fire
    assign ar_fire[c] = client_req[c].ar_valid && client_rsp[c].ar_ready;
    assign aw_fire[c] = client_req[c].aw_valid && client_rsp[c].aw_ready;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_hold_q <= '0;
      aw_hold_q <= '0;
      w_hold_q  <= '0;
      ar_held_q <= '0;
      aw_held_q <= '0;
      w_held_q  <= '0;
    end else begin
      for (int c = 0; c < NumClients; c++) begin
        ar_hold_q[c] <= client_req[c].ar_valid && !client_rsp[c].ar_ready;
        aw_hold_q[c] <= client_req[c].aw_valid && !client_rsp[c].aw_ready;
        w_hold_q[c]  <= client_req[c].w_valid && !client_rsp[c].w_ready;
        ar_held_q[c] <= client_req[c].ar;
        aw_held_q[c] <= client_req[c].aw;
        w_held_q[c]  <= client_req[c].w;
      end
    end
  end

  // MASTER SIDE
  // A B response is only given for a write ID with an AW accepted on the
  // master and no response yet. R is left idle.
  open_t        [NumWriteIds-1:0] master_open_q;
  logic                           b_hold_q;
  mz_axi128_b_t                   b_held_q;
  mz_axi128_b_t                   b_new;
  logic                           master_ar_fire;
  logic                           master_aw_fire;
  logic                           master_w_fire;
  logic                           master_b_fire;

  function automatic int unsigned write_index(logic [AxiMstIdWidth-1:0] id);
    return int'({id[ClientIdBit], id[0]});
  endfunction

  always_comb begin
    b_new = '0;
    b_new.id = {stimulus_i[BBit+1], 2'b00, stimulus_i[BBit]};
    master_rsp = '0;
    master_rsp.ar_ready = stimulus_i[ReadyBit];
    master_rsp.aw_ready = stimulus_i[ReadyBit+1];
    master_rsp.w_ready = stimulus_i[ReadyBit+2];
    master_rsp.b_valid = b_hold_q ||
        (stimulus_i[WatchBit-1] && master_open_q[write_index(b_new.id)] != '0);
    master_rsp.b = b_hold_q ? b_held_q : b_new;

    master_ar_fire = master_req.ar_valid && master_rsp.ar_ready;
    master_aw_fire = master_req.aw_valid && master_rsp.aw_ready;
    master_w_fire = master_req.w_valid && master_rsp.w_ready;
    master_b_fire = master_rsp.b_valid && master_req.b_ready;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      master_open_q <= '0;
      b_hold_q <= 1'b0;
      b_held_q <= '0;
    end else begin
      for (int i = 0; i < NumWriteIds; i++) begin
        master_open_q[i] <=
            master_open_q[i] + open_t'(master_aw_fire && write_index(master_req.aw.id) == i) -
            open_t'(master_b_fire && write_index(master_rsp.b.id) == i);
      end
      b_hold_q <= master_rsp.b_valid && !master_req.b_ready;
      b_held_q <= master_rsp.b;
    end
  end

  // ADDRESS REGISTERS
  // Each AR and AW granted to a client must reach the master once and
  // unchanged, and the register in front of the port holds one.
  logic [1:0] ar_count_q;
  logic [1:0] aw_count_q;
  ax_t        ar_expected_q;
  ax_t        aw_expected_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_count_q    <= '0;
      aw_count_q    <= '0;
      ar_expected_q <= '0;
      aw_expected_q <= '0;
    end else begin
      ar_count_q <= ar_count_q + 2'(ar_fire[0]) + 2'(ar_fire[1]) - 2'(master_ar_fire);
      aw_count_q <= aw_count_q + 2'(aw_fire[0]) + 2'(aw_fire[1]) - 2'(master_aw_fire);
      if (ar_fire[1]) ar_expected_q <= client_req[1].ar;
      else if (ar_fire[0]) ar_expected_q <= client_req[0].ar;
      if (aw_fire[1]) aw_expected_q <= client_req[1].aw;
      else if (aw_fire[0]) aw_expected_q <= client_req[0].aw;
    end
  end

  // W OWNERS
  // The client of every granted AW joins the back, and a W beat with last
  // set on the master takes the front away.
  logic [OwnerDepth-1:0] owner_q;
  logic [$clog2(OwnerDepth)-1:0] owner_head_q;
  logic [$clog2(OwnerDepth)-1:0] owner_tail_q;
  logic [$clog2(OwnerDepth):0] owner_count_q;
  logic owner;
  logic owner_pop;

  assign owner = owner_q[owner_head_q];
  assign owner_pop = master_w_fire && master_req.w.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_q <= '0;
      owner_head_q <= '0;
      owner_tail_q <= '0;
      owner_count_q <= '0;
    end else begin
      if (aw_fire != '0) begin
        owner_q[owner_tail_q] <= aw_fire[1];
        owner_tail_q <= owner_tail_q + 1'b1;
      end
      if (owner_pop) begin
        owner_head_q <= owner_head_q + 1'b1;
      end
      owner_count_q <= owner_count_q + ($clog2(
          OwnerDepth
      ) + 1)'(aw_fire != '0) - ($clog2(
          OwnerDepth
      ) + 1)'(owner_pop);
    end
  end

  // OPEN WRITES
  // Writes are counted per ID from the client's AW grant to the B response.
  open_t [NumWriteIds-1:0] open_q;
  open_t                   open_total;
  logic                    any_aw_fire;

  assign any_aw_fire = aw_fire != '0;

  always_comb begin
    open_total = '0;
    for (int i = 0; i < NumWriteIds; i++) begin
      open_total = open_total + open_q[i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else begin
      for (int i = 0; i < NumWriteIds; i++) begin
        open_q[i] <= open_q[i] + open_t'(aw_fire[0] && write_index(client_req[0].aw.id) == i) +
            open_t'(aw_fire[1] && write_index(client_req[1].aw.id) == i) -
            open_t'(master_b_fire && write_index(master_rsp.b.id) == i);
      end
    end
  end

  // DEMAND WAIT
  // D-cache grants are counted while an I-cache demand read waits and no
  // write is open, the case in which nothing blocks the demand read.
  logic       demand_waiting;
  logic       demand_free;
  logic [1:0] dcache_grants_q;

  assign demand_waiting = client_req[IcacheClient].ar_valid &&
      !client_req[IcacheClient].ar.id[PrefetchIdBit];
  assign demand_free = demand_waiting && open_total == '0 && !any_aw_fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dcache_grants_q <= '0;
    end else if (!demand_free || ar_fire[IcacheClient]) begin
      dcache_grants_q <= '0;
    end else if (ar_fire[DcacheClient] && dcache_grants_q != 2'd3) begin
      dcache_grants_q <= dcache_grants_q + 1'b1;
    end
  end

  // WATCHED WRITE
  // A write chosen freely at its AW grant keeps its line range until the B
  // response of its ID that retires it, after the older writes of that ID.
  function automatic line_t first_line(ax_t ax);
    logic [AddrWidth-1:0] span;
    logic [AddrWidth-1:0] start;
    span  = (AddrWidth'(ax.len) + 1) << ax.size;
    start = (ax.burst == AxiBurstWrap) ? (ax.addr & ~(span - 1)) : ax.addr;
    return start[AddrWidth-1:LineOffsetWidth];
  endfunction

  function automatic line_t last_line(ax_t ax);
    logic [AddrWidth-1:0] span;
    logic [AddrWidth-1:0] start;
    logic [AddrWidth-1:0] final_byte;
    span = (AddrWidth'(ax.len) + 1) << ax.size;
    start = (ax.burst == AxiBurstWrap) ? (ax.addr & ~(span - 1)) : ax.addr;
    final_byte = start + span - 1;
    return final_byte[AddrWidth-1:LineOffsetWidth];
  endfunction

  logic                      watched_q;
  logic  [AxiMstIdWidth-1:0] watched_id_q;
  line_t                     watched_first_q;
  line_t                     watched_last_q;
  open_t                     watched_ahead_q;
  logic                      watch_start;
  logic                      watch_client;
  logic                      watched_b;
  line_t                     read_line;
  logic                      read_in_watched;

  assign watch_client = aw_fire[1];
  assign watch_start = stimulus_i[WatchBit] && any_aw_fire && !watched_q;
  assign watched_b = watched_q && master_b_fire && master_rsp.b.id == watched_id_q;
  assign read_line = client_req[IcacheClient].ar.addr[AddrWidth-1:LineOffsetWidth];
  assign read_in_watched = watched_q && read_line >= watched_first_q && read_line <= watched_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watched_q <= 1'b0;
      watched_id_q <= '0;
      watched_first_q <= '0;
      watched_last_q <= '0;
      watched_ahead_q <= '0;
    end else if (watch_start) begin
      watched_q <= 1'b1;
      watched_id_q <= client_req[watch_client].aw.id;
      watched_first_q <= first_line(client_req[watch_client].aw);
      watched_last_q <= last_line(client_req[watch_client].aw);
      watched_ahead_q <= open_q[write_index(
          client_req[watch_client].aw.id
      )] - open_t'(master_b_fire && master_rsp.b.id == client_req[watch_client].aw.id);
    end else if (watched_b) begin
      if (watched_ahead_q == '0) begin
        watched_q <= 1'b0;
      end else begin
        watched_ahead_q <= watched_ahead_q - 1'b1;
      end
    end
  end

  // EXPECTED RESULTS
  logic ar_ok;
  logic aw_ok;
  logic w_owner_ok;
  logic w_ready_ok;

  always_comb begin
    ar_ok = ar_count_q <= 2'd1 && master_req.ar_valid == (ar_count_q == 2'd1) &&
        (!master_req.ar_valid || master_req.ar == ar_expected_q);
    aw_ok = aw_count_q <= 2'd1 && master_req.aw_valid == (aw_count_q == 2'd1) &&
        (!master_req.aw_valid || master_req.aw == aw_expected_q);
    w_owner_ok = master_req.w_valid == (owner_count_q != '0 && client_req[owner].w_valid) &&
        (!master_req.w_valid || master_req.w == client_req[owner].w);
    w_ready_ok = 1'b1;
    for (int c = 0; c < NumClients; c++) begin
      w_ready_ok = w_ready_ok && client_rsp[c].w_ready ==
          (owner_count_q != '0 && owner == 1'(c) && master_rsp.w_ready);
    end
  end

  assign checked_o = owner_pop || (demand_free && ar_fire[IcacheClient]) ||
      (read_in_watched && client_req[IcacheClient].ar_valid);

  // PROPERTIES
`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      ar_one_grant : assert (ar_fire != 2'b11 && aw_fire != 2'b11);
      ar_forwarded : assert (ar_ok && aw_ok);
      w_owner : assert (w_owner_ok && owner_count_q <= ($clog2(OwnerDepth) + 1)'(WQueueDepth));
      w_single_client : assert (w_ready_ok);
      demand_wait : assert (!(demand_free && ar_fire[DcacheClient] && dcache_grants_q != '0));
      no_read_in_aw_grant : assert (!(any_aw_fire && ar_fire[IcacheClient]));
      read_after_write : assert (!(read_in_watched && ar_fire[IcacheClient]));
    end
  end
`else
  ar_one_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_fire != 2'b11 && aw_fire != 2'b11);

  ar_forwarded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_ok && aw_ok);

  w_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_owner_ok && owner_count_q <= ($clog2(
      OwnerDepth
  ) + 1)'(WQueueDepth));

  w_single_client :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_ready_ok);

  demand_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      demand_free && ar_fire[DcacheClient] |-> dcache_grants_q == '0);

  no_read_in_aw_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) any_aw_fire |-> !ar_fire[IcacheClient]);

  read_after_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_in_watched |-> !ar_fire[IcacheClient]);
`endif

endmodule
