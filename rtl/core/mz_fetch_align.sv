// Aligner that cuts the next bundle from the head of the fetch queue.
module mz_fetch_align #(
    parameter mz_pkg::mz_cfg_t Cfg = mz_pkg::MzDefaultCfg,
    localparam int unsigned ReadWords = mz_pkg::NumSlots,
    localparam int unsigned CountWidth = $clog2(Cfg.fetch_queue_words + 1),
    localparam int unsigned WordAddrWidth = mz_pkg::AddrWidth - 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [ReadWords-1:0][31:0] word_i,  // queue head first
    input mz_pkg::mz_cause_e [ReadWords-1:0] cause_i,
    input logic [ReadWords-1:0] mark_i,  // last word of a predicted branch
    input logic [ReadWords-1:0][WordAddrWidth-1:0] target_i,
    input logic [CountWidth-1:0] count_i,
    input mz_pkg::addr_t pc_i,
    output mz_pkg::mz_bundle_t bundle_o,
    output logic [1:0] length_o
);

  import mz_pkg::*;

  localparam int unsigned BitP = 31;
  localparam int unsigned BitE = 30;
  localparam word_t NopWord = 32'h0;

  logic [ReadWords-1:0] present;
  logic [ReadWords-1:0] bit_p;
  logic [ReadWords-1:0] bit_e;
  logic [1:0] length;
  logic complete;
  logic overflow;
  mz_cause_e last_cause;
  logic last_mark;
  logic [WordAddrWidth-1:0] last_target;

  // WORD FLAGS
  always_comb begin
    for (int unsigned index = 0; index < ReadWords; index++) begin
      present[index] = count_i > CountWidth'(index);
      bit_p[index]   = word_i[index][BitP];
      bit_e[index]   = word_i[index][BitE];
    end
  end

  // LENGTH AND COMPLETION
  // A faulting word is held as a NOP with E set, so the bundle ends at the
  // first faulting word without any extra term here.
  always_comb begin
    if (bit_e[0]) begin
      length = 2'd1;
    end else if (bit_e[1]) begin
      length = 2'd2;
    end else begin
      length = 2'd3;
    end

    complete = present[0] && (bit_e[0] || (present[1] && (bit_e[1] || present[2])));
  end

  // SLOT OVERFLOW
  always_comb begin
    overflow = 1'b0;
    if (!bit_e[0] && bit_p[0] && bit_p[1]) begin
      overflow = 1'b1;
    end
    if (!bit_e[0] && !bit_e[1] && (bit_p[0] || bit_p[1] || bit_p[2] || !bit_e[2])) begin
      overflow = 1'b1;
    end
  end

  // LAST WORD
  // Only the last word of a bundle can carry a fault, so its address is the
  // bundle PC plus four per earlier word. A marked word always has E, so it
  // is the last word of the bundle that holds it.
  always_comb begin
    unique case (length)
      2'd1: begin
        last_cause  = cause_i[0];
        last_mark   = mark_i[0];
        last_target = target_i[0];
      end
      2'd2: begin
        last_cause  = cause_i[1];
        last_mark   = mark_i[1];
        last_target = target_i[1];
      end
      default: begin
        last_cause  = cause_i[2];
        last_mark   = mark_i[2];
        last_target = target_i[2];
      end
    endcase
  end

  // SLOT EXPANSION
  always_comb begin
    bundle_o = '0;
    bundle_o.valid = complete;
    bundle_o.pc = pc_i;
    bundle_o.len = length;
    bundle_o.illegal = overflow;

    for (int w = 0; w < NumSlots; w++) begin
      bundle_o.word[w] = (w < int'(length)) ? word_i[w] : '0;
    end

    bundle_o.slot[0] = bit_p[0] ? NopWord : word_i[0];

    if (bit_p[0]) begin
      bundle_o.slot[1] = word_i[0];
    end else if (length != 2'd1 && !bit_p[1]) begin
      bundle_o.slot[1] = word_i[1];
    end else begin
      bundle_o.slot[1] = NopWord;
    end

    if (length != 2'd1 && (bit_p[0] ^ bit_p[1])) begin
      bundle_o.slot[2] = word_i[1];
    end else if (length == 2'd3 && !bit_p[0] && !bit_p[1] && !bit_p[2]) begin
      bundle_o.slot[2] = word_i[2];
    end else begin
      bundle_o.slot[2] = NopWord;
    end

    bundle_o.fetch_cause = last_cause;
    if (last_cause != CauseNone) begin
      bundle_o.fetch_faddr = pc_i + {28'd0, length - 2'd1, 2'b00};
    end

    if (complete && last_mark) begin
      bundle_o.pred_taken  = 1'b1;
      bundle_o.pred_target = {last_target, 2'b00};
    end
  end

  assign length_o = length;

  // ASSERTIONS
`ifndef SYNTHESIS
  fault_word_ends_bundle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      complete && bundle_o.fetch_cause != CauseNone |-> bit_e[length - 2'd1] && !bit_p[length - 2'd1]);

  mark_has_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      complete && last_mark |-> bit_e[length - 2'd1]);

  earlier_words_unmarked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      complete && length != 2'd1 |-> !mark_i[0] && (length != 2'd3 || !mark_i[1]));

  earlier_words_clean :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      complete && length != 2'd1 |-> cause_i[0] == CauseNone);
`endif

endmodule
