// Eight address generators with speculative and committed indexes.
module mz_agu
  import mz_pkg::*;
#(
    parameter mz_cfg_t Cfg = MzDefaultCfg,
    localparam int unsigned AgWidth = $clog2(NumAgs)
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    // EX1 lookup
    input  logic     [NumMemSlots-1:0]              ex1_use_i,
    input  logic     [NumMemSlots-1:0][AgWidth-1:0] ex1_ag_i,
    input  mz_size_e [NumMemSlots-1:0]              ex1_size_i,
    input  logic                                    ex1_advance_i,   // EX1 moves on to EX2
    output word_t    [NumMemSlots-1:0]              ex1_base_o,
    output word_t    [NumMemSlots-1:0]              ex1_offset_o,    // index before the access
    output word_t    [NumMemSlots-1:0]              ex1_index_o,     // index after the access
    // Commit
    input  logic     [NumMemSlots-1:0]              commit_we_i,
    input  logic     [NumMemSlots-1:0][AgWidth-1:0] commit_ag_i,
    input  word_t    [NumMemSlots-1:0]              commit_index_i,
    input  logic                                    flush_i,
    // Control register ports
    input  logic                                    cr_we_i,
    input  logic     [ CrIdxWidth-1:0]              cr_idx_i,
    input  word_t                                   cr_wdata_i,
    input  logic     [ CrIdxWidth-1:0]              cr_rd_idx_i,
    output word_t                                   cr_rdata_o
);

  typedef logic [AgWidth-1:0] ag_t;

  // The configuration has no AG option
  mz_cfg_t unused_cfg;
  assign unused_cfg = Cfg;

  // REGISTERS
  word_t [NumAgs-1:0] base_q;
  word_t [NumAgs-1:0] len_q;
  word_t [NumAgs-1:0] stride_q;
  word_t [NumAgs-1:0] index_q;  // committed
  word_t [NumAgs-1:0] spec_index_q;  // advanced in EX1
  logic  [NumAgs-1:0] bit_reverse_q;

  function automatic word_t reverse(input word_t value);
    word_t reversed;
    for (int i = 0; i < XlenWidth; i++) begin
      reversed[i] = value[XlenWidth-1-i];
    end
    return reversed;
  endfunction

  // The three sums are formed side by side so the choice between them is
  // the only step after the first add.
  function automatic word_t next_index(input word_t index, input word_t stride, input word_t len,
                                       input logic bit_reverse, input mz_size_e size);
    word_t mask;
    word_t sum;
    word_t minus_len;
    word_t plus_len;
    word_t result;
    mask = ~((word_t'(1) << size) - word_t'(1));
    sum = index + stride;
    minus_len = index + stride - len;
    plus_len = index + stride + len;
    if (bit_reverse) begin
      result = reverse(reverse(index & mask) + reverse(stride & mask)) & mask;
    end else if (len == '0) begin
      result = sum;
    end else if (!stride[XlenWidth-1] && sum >= len) begin
      result = minus_len;
    end else if (stride[XlenWidth-1] && sum[XlenWidth-1]) begin
      result = plus_len;
    end else begin
      result = sum;
    end
    return result;
  endfunction

  // EX1
  for (genvar s = 0; s < NumMemSlots; s++) begin : g_slot
    assign ex1_base_o[s] = base_q[ex1_ag_i[s]];
    assign ex1_offset_o[s] = spec_index_q[ex1_ag_i[s]];
    assign ex1_index_o[s] = next_index(
        spec_index_q[ex1_ag_i[s]],
        stride_q[ex1_ag_i[s]],
        len_q[ex1_ag_i[s]],
        bit_reverse_q[ex1_ag_i[s]],
        ex1_size_i[s]
    );
  end

  // CONTROL REGISTER DECODE
  logic         cr_ag_write;
  ag_t          cr_ag;
  mz_ag_field_e cr_field;

  assign cr_ag_write = cr_we_i && (cr_idx_i >= CrAgFirst);
  assign cr_ag = cr_idx_i[2+:AgWidth];
  assign cr_field = mz_ag_field_e'(cr_idx_i[1:0]);

  // COMMITTED STATE
  word_t [NumAgs-1:0] index_next;

  always_comb begin
    index_next = index_q;
    for (int s = 0; s < NumMemSlots; s++) begin
      if (commit_we_i[s]) begin
        index_next[commit_ag_i[s]] = commit_index_i[s];
      end
    end
    if (cr_ag_write && cr_field == AgIndex) begin
      index_next[cr_ag] = cr_wdata_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q <= '0;
      len_q <= '0;
      stride_q <= '0;
      index_q <= '0;
      bit_reverse_q <= '0;
    end else begin
      index_q <= index_next;
      if (cr_ag_write) begin
        unique case (cr_field)
          AgBase:   base_q[cr_ag] <= cr_wdata_i;
          AgLen:    len_q[cr_ag] <= cr_wdata_i;
          AgStride: stride_q[cr_ag] <= cr_wdata_i;
          default:  ;
        endcase
      end
      if (cr_we_i && cr_idx_i == CrAgBrev) begin
        bit_reverse_q <= cr_wdata_i[NumAgs-1:0];
      end
    end
  end

  // SPECULATIVE INDEXES
  // An EX2 flush copies the committed indexes, including the updates of a
  // bundle that commits in the same cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spec_index_q <= '0;
    end else if (flush_i) begin
      spec_index_q <= index_next;
    end else begin
      if (ex1_advance_i) begin
        for (int s = 0; s < NumMemSlots; s++) begin
          if (ex1_use_i[s]) begin
            spec_index_q[ex1_ag_i[s]] <= ex1_index_o[s];
          end
        end
      end
      if (cr_ag_write && cr_field == AgIndex) begin
        spec_index_q[cr_ag] <= cr_wdata_i;
      end
    end
  end

  // CONTROL REGISTER READ
  always_comb begin
    cr_rdata_o = '0;
    if (cr_rd_idx_i == CrAgBrev) begin
      cr_rdata_o = word_t'(bit_reverse_q);
    end else if (cr_rd_idx_i >= CrAgFirst) begin
      unique case (mz_ag_field_e'(cr_rd_idx_i[1:0]))
        AgBase:   cr_rdata_o = base_q[cr_rd_idx_i[2+:AgWidth]];
        AgLen:    cr_rdata_o = len_q[cr_rd_idx_i[2+:AgWidth]];
        AgStride: cr_rdata_o = stride_q[cr_rd_idx_i[2+:AgWidth]];
        default:  cr_rdata_o = index_q[cr_rd_idx_i[2+:AgWidth]];
      endcase
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  distinct_ags :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ex1_advance_i && (&ex1_use_i) |-> ex1_ag_i[0] != ex1_ag_i[1]);

  distinct_commit_ags :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (&commit_we_i) |-> commit_ag_i[0] != commit_ag_i[1]);
`endif

endmodule
