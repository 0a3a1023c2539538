// Operand scoreboard of DE, with bypass selection and stall.
module mz_scoreboard
  import mz_pkg::*;
  import mz_issue_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    // Every unit takes the configuration, although this one has no option.
    parameter mz_cfg_t Cfg = MzDefaultCfg
    // verilator lint_on UNUSEDPARAM
) (
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    input  logic                                                   de_valid_i,
    input  mz_slot_op_t       [   NumSlots-1:0]                    de_op_i,
    input  logic              [ NumWriters-1:0]                    writer_valid_i,
    input  logic              [ NumWriters-1:0]                    writer_pair_i,
    input  reg_idx_t          [ NumWriters-1:0]                    writer_rd_i,
    input  mz_result_e        [ NumWriters-1:0]                    writer_result_i,
    input  tag_t              [            1:0]                    late_tag_i,       // EX1 and EX2
    output mz_bypass_select_t [   NumSlots-1:0][NumPorts-1:0][1:0] sel_o,
    output mz_acc_late_t      [NumMulSlots-1:0]                    acc_late_o,
    output logic                                                   stall_o
);

  localparam int unsigned NumHalves = 2;

  logic [NumSlots-1:0][NumPorts-1:0][NumHalves-1:0] ready;
  logic [NumSlots-1:0][NumPorts-1:0][NumHalves-1:0] late;
  // Only port C of the multiply slots is read back, for late accumulators
  // verilator lint_off UNUSEDSIGNAL
  logic [NumSlots-1:0][NumPorts-1:0][NumHalves-1:0][NumStages-1:0] stage_hit;
  logic [NumSlots-1:0][NumPorts-1:0][NumHalves-1:0][NumSlots-1:0] slot_hit;
  // verilator lint_on UNUSEDSIGNAL

  // SOURCE SELECTION
  for (genvar s = 0; s < NumSlots; s++) begin : g_slot
    for (genvar p = 0; p < NumPorts; p++) begin : g_port
      for (genvar h = 0; h < NumHalves; h++) begin : g_half
        mz_read_t read;
        reg_idx_t reg_idx;
        logic used;
        logic [NumStages-1:0][NumSlots-1:0] match;
        logic [NumStages-1:0] any;
        logic [NumSlots-1:0] youngest;
        logic [NumStages-1:0] take;
        mz_result_e result;

        assign read = de_op_i[s].read[p];
        assign reg_idx = {read.idx[4:1], read.idx[0] | h[0]};
        assign used = de_valid_i && read.used && ((h == 0) || read.pair);

        always_comb begin
          for (int st = 0; st < NumStages; st++) begin
            for (int k = 0; k < NumSlots; k++) begin
              match[st][k] = writer_valid_i[st*NumSlots+k]
                  && (writer_rd_i[st*NumSlots+k][4:1] == reg_idx[4:1])
                  && (writer_pair_i[st*NumSlots+k] || (writer_rd_i[st*NumSlots+k][0] == reg_idx[0]));
            end
            any[st] = |match[st];
          end
        end

        // EX1 holds the youngest bundle, EX3 the oldest
        assign take[0] = any[0];
        assign take[1] = any[1] && !any[0];
        assign take[2] = any[2] && !any[1] && !any[0];

        always_comb begin
          youngest = '0;
          result   = ResNone;
          for (int st = 0; st < NumStages; st++) begin
            if (take[st]) youngest = match[st];
          end
          for (int st = 0; st < NumStages; st++) begin
            for (int k = 0; k < NumSlots; k++) begin
              if (take[st] && match[st][k])
                result = mz_result_e'(result | writer_result_i[st*NumSlots+k]);
            end
          end
        end

        // An accumulator from an older DMAC in EX1 or EX2 is caught up later in EX1 or EX2
        assign late[s][p][h] = used && de_op_i[s].acc_read && (p == PortC) && (h == 0)
            && (take[0] || take[1]) && (result == ResDmac);

        always_comb begin
          ready[s][p][h] = 1'b1;
          if (used && take[0]) begin
            ready[s][p][h] = (result == ResAlu) || (result == ResXsh) || (result == ResImm);
          end else if (used && take[1]) begin
            ready[s][p][h] = (result != ResDmac);
          end
          if (late[s][p][h]) ready[s][p][h] = 1'b1;
        end

        always_comb begin
          sel_o[s][p][h] = '0;
          if (used && !late[s][p][h]) begin
            sel_o[s][p][h].rf = !(|any);
            for (int st = 0; st < NumStages; st++) begin
              for (int k = 0; k < NumSlots; k++) begin
                sel_o[s][p][h].writer[st*NumSlots+k] = take[st] && match[st][k];
              end
            end
            sel_o[s][p][h].upper = reg_idx[0] && (|(sel_o[s][p][h].writer & writer_pair_i));
          end
        end

        assign stage_hit[s][p][h] = take;
        assign slot_hit[s][p][h]  = youngest;
      end
    end
  end

  // LATE ACCUMULATORS
  for (genvar s = 0; s < NumMulSlots; s++) begin : g_acc
    logic from_ex1;
    logic [SlotIdxWidth-1:0] slot;

    assign from_ex1 = stage_hit[s][PortC][0][0];

    always_comb begin
      slot = '0;
      for (int k = 0; k < NumSlots; k++) begin
        if (slot_hit[s][PortC][0][k]) slot = SlotIdxWidth'(k);
      end
    end

    assign acc_late_o[s].pending = late[s][PortC][0];
    assign acc_late_o[s].tag = from_ex1 ? late_tag_i[0] : late_tag_i[1];
    assign acc_late_o[s].slot = slot;
  end

  // STALL
  assign stall_o = !(&ready);

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar s = 0; s < NumSlots; s++) begin : g_sel_check
    for (genvar p = 0; p < NumPorts; p++) begin : g_port_check
      for (genvar h = 0; h < NumHalves; h++) begin : g_half_check
        sel_one_hot :
        assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
            {sel_o[s][p][h].writer, sel_o[s][p][h].rf}
        ));

        late_has_no_source :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            late[s][p][h] |-> (sel_o[s][p][h] == '0));
      end
    end
  end

  for (genvar st = 0; st < NumStages; st++) begin : g_stage_check
    for (genvar r = 0; r < NumRegs; r++) begin : g_reg_check
      logic [NumSlots-1:0] writes;
      for (genvar k = 0; k < NumSlots; k++) begin : g_writer
        assign writes[k] = writer_valid_i[st*NumSlots+k]
            && (writer_rd_i[st*NumSlots+k][4:1] == 4'(r >> 1))
            && (writer_pair_i[st*NumSlots+k] || (writer_rd_i[st*NumSlots+k][0] == r[0]));
      end

      one_writer_per_stage :
      assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(writes));
    end
  end
`endif

endmodule
