// MPU region registers with an active and a shadow set, and the set switch.
module mz_mpu
  import mz_pkg::*;
#(
    parameter mz_cfg_t Cfg        = MzDefaultCfg,
    parameter type     creg_req_t = mz_creg_req_t,
    parameter type     creg_rsp_t = mz_creg_rsp_t,
    parameter type     hreg_req_t = mz_hreg_req_t,
    parameter type     hreg_rsp_t = mz_hreg_rsp_t
) (
    input logic clk_i,
    // Assertions also read the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Register access
    input  creg_req_t creg_req_i,
    output creg_rsp_t creg_rsp_o,
    input  hreg_req_t host_req_i,
    output hreg_rsp_t host_rsp_o,

    // Set switch
    input  logic switch_req_i,
    input  logic switch_set_i,
    input  logic core_running_i,
    output logic core_switch_o,
    input  logic core_switch_i,
    output logic switch_done_o,

    output mz_mpu_set_t   region_o,
    output mz_mpu_trace_t trace_o
);

  localparam int unsigned NumMpuRegions = MpuRegions;
  localparam int unsigned RegionIdxBits = $clog2(NumMpuRegions);
  localparam int unsigned NumLanes = 2;
  localparam logic [MpuOffsetWidth-1:0] StatusOffset = '0;
  localparam word_t GrainMask = 32'hFFFF_FFE0;

  // Region 0 of both sets resets to the whole map with every permission, so
  // code that never sets up the MPU runs as before in either mode.
  localparam mz_mpu_region_t OpenRegion = '{
      enable: 1'b1,
      user: 3'b111,
      supervisor: 3'b111,
      base: '0,
      limit: '1
  };

  typedef logic [MpuOffsetWidth-1:0] offset_t;

  typedef enum logic [1:0] {
    FieldBase  = 2'd0,
    FieldLimit = 2'd1,
    FieldPerm  = 2'd2
  } field_e;

  if (Cfg.mpu_regions != MpuRegions) begin : g_cfg_check
    $error("mz_mpu: Cfg.mpu_regions must equal MpuRegions");
  end

  // OFFSET DECODE
  // Set s starts at 0x100 * (s + 1), so offset bit 9 selects the set. Region
  // r sits 16 * r bytes into its set.
  function automatic logic is_region(input offset_t offset);
    return (offset[11:10] == 2'b00) && (offset[9:8] == 2'd1 || offset[9:8] == 2'd2) &&
        (offset[3:2] != 2'd3) && (offset[1:0] == 2'b00) &&
        (32'(offset[7:4]) < NumMpuRegions);
  endfunction

  function automatic logic known(input offset_t offset);
    return (offset == StatusOffset) || is_region(offset);
  endfunction

  // STATE
  mz_mpu_region_t [MpuSets-1:0][NumMpuRegions-1:0] set_q;
  logic active_q;

  function automatic word_t read_word(input offset_t offset);
    mz_mpu_region_t region;
    word_t value;
    region = set_q[offset[9]][offset[4+:RegionIdxBits]];
    value  = '0;
    if (offset == StatusOffset) begin
      value = word_t'(active_q);
    end else if (is_region(offset)) begin
      unique case (field_e'(offset[3:2]))
        FieldBase: value = {region.base, 5'b0};
        FieldLimit: value = {region.limit, 5'b0};
        default: value = {23'b0, region.enable, 1'b0, region.user, 1'b0, region.supervisor};
      endcase
    end
    return value;
  endfunction

  // Stored value of a write, after the dropped bits
  function automatic word_t stored(input logic [1:0] field, input word_t data);
    word_t value;
    unique case (field_e'(field))
      FieldBase, FieldLimit: value = data & GrainMask;
      default: value = data & 32'h0000_0177;
    endcase
    return value;
  endfunction

  // WRITE PORTS
  // A later slot wins on one register, so a host write beats a core write
  // of the same cycle.
  logic    [MpuWriteSlots-1:0] write_hit;
  offset_t [MpuWriteSlots-1:0] write_offset;
  word_t   [MpuWriteSlots-1:0] write_data;
  offset_t                     core_offset;
  logic    [     NumLanes-1:0] lane_active;
  logic    [     NumLanes-1:0] lane_err;
  offset_t [     NumLanes-1:0] lane_offset;

  assign core_offset = {creg_req_i.offset[MpuOffsetWidth-1:2], 2'b00};

  always_comb begin
    write_offset[0] = core_offset;
    write_data[0] = creg_req_i.wdata;
    write_hit[0] = creg_req_i.valid && creg_req_i.we && is_region(core_offset) &&
        (core_offset[9] != active_q);
    for (int l = 0; l < NumLanes; l++) begin
      lane_offset[l] = {host_req_i.wr_offset, 1'(l), 2'b00};
      lane_active[l] = host_req_i.wr_strb[4*l+:4] != 4'h0;
      lane_err[l] = lane_active[l] &&
          (!known(lane_offset[l]) || host_req_i.wr_strb[4*l+:4] != 4'hf);
      write_offset[l+1] = lane_offset[l];
      write_data[l+1] = host_req_i.wr_data[32*l+:32];
      write_hit[l+1] = host_req_i.wr_valid && lane_active[l] && is_region(lane_offset[l]) &&
          (lane_offset[l][9] != active_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_q <= '0;
      for (int s = 0; s < MpuSets; s++) begin
        set_q[s][0] <= OpenRegion;
      end
    end else begin
      for (int w = 0; w < MpuWriteSlots; w++) begin
        if (write_hit[w]) begin
          unique case (field_e'(write_offset[w][3:2]))
            FieldBase:
            set_q[write_offset[w][9]][write_offset[w][4+:RegionIdxBits]].base <=
                write_data[w][AddrWidth-1:MpuGrainBits];
            FieldLimit:
            set_q[write_offset[w][9]][write_offset[w][4+:RegionIdxBits]].limit <=
                write_data[w][AddrWidth-1:MpuGrainBits];
            default: begin
              set_q[write_offset[w][9]][write_offset[w][4+:RegionIdxBits]].supervisor <=
                  write_data[w][2:0];
              set_q[write_offset[w][9]][write_offset[w][4+:RegionIdxBits]].user <=
                  write_data[w][6:4];
              set_q[write_offset[w][9]][write_offset[w][4+:RegionIdxBits]].enable <=
                  write_data[w][8];
            end
          endcase
        end
      end
    end
  end

  // READS
  always_comb begin
    creg_rsp_o = '0;
    creg_rsp_o.err = creg_req_i.valid && !known(core_offset);
    creg_rsp_o.rdata = read_word(core_offset);
  end

  always_comb begin
    host_rsp_o = '0;
    host_rsp_o.wr_err = |lane_err;
    for (int l = 0; l < NumLanes; l++) begin
      host_rsp_o.rd_data[32*l+:32] = read_word({host_req_i.rd_offset, 1'(l), 2'b00});
      if (host_req_i.rd_lanes[l] && !known({host_req_i.rd_offset, 1'(l), 2'b00})) begin
        host_rsp_o.rd_err = 1'b1;
      end
    end
  end

  // SET SWITCH
  // A running core takes the switch at a bundle boundary. The request stays
  // high in the cycle of switch_done_o, so done blocks a second switch.
  logic switch_now;
  logic done_q;

  assign core_switch_o = switch_req_i && core_running_i && !done_q;
  assign switch_now = (switch_req_i && !core_running_i && !done_q) || core_switch_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      done_q   <= 1'b0;
    end else begin
      done_q <= switch_now;
      if (switch_now) begin
        active_q <= switch_set_i;
      end
    end
  end

  assign switch_done_o = done_q;
  assign region_o = set_q[active_q];

  // TRACE
  mz_mpu_trace_t trace_d;

  always_comb begin
    trace_d = '0;
    for (int w = 0; w < MpuWriteSlots; w++) begin
      trace_d.write[w].valid  = write_hit[w];
      trace_d.write[w].offset = write_hit[w] ? write_offset[w] : '0;
      trace_d.write[w].data   = write_hit[w] ? stored(write_offset[w][3:2], write_data[w]) : '0;
    end
    trace_d.sw_valid = switch_now;
    trace_d.sw_set   = switch_now && switch_set_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trace_o <= '0;
    end else begin
      trace_o <= trace_d;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  core_switch_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) core_switch_i |-> core_switch_o);

  host_write_clean :
  assert property (@(posedge clk_i) disable iff (!rst_ni) host_req_i.wr_valid |-> !host_rsp_o.wr_err);

  active_set_unchanged :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !switch_now |=> $stable(region_o));
`endif

endmodule
