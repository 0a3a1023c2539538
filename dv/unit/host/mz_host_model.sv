// Reference model of the host port, host registers and commands.
package mz_host_model_pkg;

  // ADDRESS MAP
  localparam int unsigned ItcmRegionBytes = 32'h8000;
  localparam int unsigned Region4Base = 32'h0002_0000;
  localparam int unsigned Region4Limit = 32'h0002_6000;
  localparam int unsigned WayBytes = 32'h2000;
  localparam int unsigned DtcmBase = 32'h0010_0000;
  localparam int unsigned DtcmBytes = 32'h0002_0000;
  localparam int unsigned RegBase = 32'h0020_0000;
  localparam int unsigned RegBytes = 32'h0001_0000;

  // RESPONSES
  // ID and CONFIG of the default build
  localparam bit [31:0] IdValue = 32'h4D5A_0100;
  localparam bit [31:0] ConfigValue = 32'h0008_4477;

  localparam bit [1:0] Okay = 2'b00;
  localparam bit [1:0] Slverr = 2'b10;
  localparam bit [1:0] Decerr = 2'b11;

  // REGION STATES
  localparam int Loading = 0;
  localparam int Sealed = 1;
  localparam int Live = 2;

  // COMMANDS AND ERRORS
  localparam int OvlLoad = 1;
  localparam int OvlCommit = 2;
  localparam int Repart = 3;
  localparam int MpuCommit = 4;
  localparam int DmaAbort = 5;

  localparam int ErrOk = 0;
  localparam int ErrBadCommand = 1;
  localparam int ErrBadArg = 2;
  localparam int ErrRegionState = 3;
  localparam int ErrBusy = 4;
  localparam int ErrRegionInUse = 5;
  localparam int ErrAborted = 7;
  localparam int ErrNotBuilt = 8;

  typedef enum int {
    TargetItcm,
    TargetDtcm,
    TargetReg,
    TargetNone
  } target_e;

  class host_model;

    // Memories
    byte unsigned itcm[Region4Limit];
    byte unsigned dtcm[DtcmBytes];
    int region_state[5];
    int itcm_ways;

    // Host registers
    bit [31:0] boot_pc;
    bit [31:0] ovl_ch;
    bit [31:0] cmd;
    bit [31:0] arg[3];
    bit [15:0] a2d_pending;
    bit [15:0] d2a_pending;
    bit [15:0] d2a_irq_en;
    bit [31:0] a2d_msg[16];
    bit [31:0] d2a_msg[16];
    bit [31:0] dma_status[8];  // channel STATUS and BYTES, which the testbench drives
    bit [31:0] dma_bytes[8];
    bit busy;
    bit done;
    bit refused;
    bit [7:0] err;

    // Overlay transfer, which the testbench's DMA stand-in never finishes on its own
    bit ovl_open;
    int ovl_region;
    int ovl_channel;
    int ovl_result[5];

    // DTCM range that the system port answers with SLVERR, set by the testbench
    int unsigned poison_lo = 0;
    int unsigned poison_hi = 0;

    // Core control and core-side inputs
    bit core_held;
    bit core_runs;
    bit core_resetting;
    bit in_running;
    bit in_wfi;
    bit [31:0] committed_pc;

    function new();
      reset();
    endfunction

    // System reset keeps memory contents and resets everything else
    function void reset();
      foreach (region_state[r]) region_state[r] = Loading;
      itcm_ways = 0;
      boot_pc = 0;
      ovl_ch = 7;
      cmd = 0;
      foreach (arg[i]) arg[i] = 0;
      a2d_pending = 0;
      d2a_pending = 0;
      d2a_irq_en  = 0;
      foreach (a2d_msg[i]) a2d_msg[i] = 0;
      foreach (d2a_msg[i]) d2a_msg[i] = 0;
      busy = 0;
      done = 0;
      refused = 0;
      ovl_open = 0;
      foreach (ovl_result[r]) ovl_result[r] = ErrOk;
      err = 0;
      core_held = 1;
      core_runs = 0;
      core_resetting = 0;
      in_running = 0;
      in_wfi = 0;
      committed_pc = 0;
    endfunction

    // DECODE
    function target_e target(bit [31:0] addr, output int region);
      region = -1;
      if (addr < Region4Base) begin
        region = addr / ItcmRegionBytes;
        return TargetItcm;
      end
      if (addr < Region4Limit) begin
        if (addr - Region4Base < itcm_ways * WayBytes) begin
          region = 4;
          return TargetItcm;
        end
        return TargetNone;
      end
      if (addr >= DtcmBase && addr < DtcmBase + DtcmBytes) return TargetDtcm;
      if (addr >= RegBase && addr < RegBase + RegBytes) return TargetReg;
      return TargetNone;
    endfunction

    function byte unsigned mem_read(bit [31:0] addr);
      int region;
      target_e t = target(addr, region);
      if (t == TargetItcm) return itcm[addr];
      return dtcm[addr-DtcmBase];
    endfunction

    function void mem_write(bit [31:0] addr, byte unsigned value);
      int region;
      target_e t = target(addr, region);
      if (t == TargetItcm) itcm[addr] = value;
      else dtcm[addr-DtcmBase] = value;
    endfunction

    // HOST REGISTER RULES
    function bit host_known(bit [15:0] offset);
      if (offset <= 16'h028) return 1;
      if (offset inside {16'h030, 16'h034}) return 1;
      if (offset >= 16'h200 && offset < 16'h240) return 1;
      if (offset inside {16'h040, 16'h044, 16'h04c, 16'h050}) return 1;
      if (offset >= 16'h080 && offset < 16'h100) return 1;
      return 0;
    endfunction

    function bit core_known(bit [15:0] offset);
      if (offset inside {16'h024, 16'h028, 16'h030, 16'h034, 16'h044, 16'h048, 16'h04c}) return 1;
      if (offset >= 16'h080 && offset < 16'h100) return 1;
      return 0;
    endfunction

    function bit [31:0] region_state_word();
      bit [31:0] value = 0;
      for (int r = 0; r < 5; r++) value[2*r+:2] = 2'(region_state[r]);
      return value;
    endfunction

    function bit [31:0] host_reg_read(bit [15:0] offset);
      if (offset >= 16'h080 && offset < 16'h0c0) return a2d_msg[(offset-16'h080)/4];
      if (offset >= 16'h0c0 && offset < 16'h100) return d2a_msg[(offset-16'h0c0)/4];
      if (offset >= 16'h200 && offset < 16'h240)
        return offset[2] ? dma_bytes[offset[5:3]] : dma_status[offset[5:3]];
      case (offset)
        16'h000: return {30'd0, core_resetting, core_runs};
        16'h004: return {28'd0, 1'b0, in_wfi, core_resetting, in_running};  // no debugger halt
        16'h008: return boot_pc;
        16'h00c: return ovl_ch;
        16'h010: return cmd;
        16'h014: return arg[0];
        16'h018: return arg[1];
        16'h01c: return arg[2];
        16'h020: return {16'd0, err, 5'd0, refused, done, busy};
        16'h024: return region_state_word();
        16'h028: return 32'(itcm_ways);
        16'h030: return IdValue;
        16'h034: return ConfigValue;
        16'h044: return 32'(a2d_pending);
        16'h04c: return 32'(d2a_pending);
        16'h050: return 32'(d2a_irq_en);
        default: return 0;
      endcase
    endfunction

    // Writes of CORE_CTRL and CMD start actions, which the testbench drives
    // through the command and core-control functions below.
    function void host_reg_write(bit [15:0] offset, bit [31:0] value);
      if (offset >= 16'h080 && offset < 16'h0c0) begin
        a2d_msg[(offset-16'h080)/4] = value;
        return;
      end
      case (offset)
        16'h008: boot_pc = {value[31:2], 2'b00};
        16'h00c: ovl_ch = {29'd0, value[2:0]};
        16'h014: arg[0] = value;
        16'h018: arg[1] = value;
        16'h01c: arg[2] = value;
        16'h040: a2d_pending |= value[15:0];
        16'h04c: d2a_pending &= ~value[15:0];
        16'h050: d2a_irq_en = value[15:0];
        default: ;
      endcase
    endfunction

    // CORE SIDE
    function bit [31:0] core_reg_read(bit [15:0] offset, output bit error);
      error = !core_known(offset);
      if (error) return 0;
      if (offset >= 16'h080 && offset < 16'h0c0) return a2d_msg[(offset-16'h080)/4];
      if (offset >= 16'h0c0 && offset < 16'h100) return d2a_msg[(offset-16'h0c0)/4];
      case (offset)
        16'h024: return region_state_word();
        16'h028: return 32'(itcm_ways);
        16'h030: return IdValue;
        16'h034: return ConfigValue;
        16'h044: return 32'(a2d_pending);
        16'h04c: return 32'(d2a_pending);
        default: return 0;
      endcase
    endfunction

    function bit core_reg_write(bit [15:0] offset, bit [31:0] value);
      if (!core_known(offset)) return 1;
      if (offset >= 16'h0c0 && offset < 16'h100) d2a_msg[(offset-16'h0c0)/4] = value;
      else if (offset == 16'h044) a2d_pending &= ~value[15:0];
      else if (offset == 16'h048) d2a_pending |= value[15:0];
      return 0;
    endfunction

    function bit ap_irq();
      return (d2a_pending & d2a_irq_en) != 0;
    endfunction

    // WRITE BEAT
    // Returns the beat response and performs the beat when it is OKAY.
    function bit [1:0] write_beat(bit [31:0] addr, bit [63:0] data, bit [7:0] strb);
      int region;
      bit [31:0] base = {addr[31:3], 3'b000};
      target_e t = target(base, region);
      case (t)
        TargetNone: return Decerr;
        TargetItcm: begin
          if (region_state[region] != Loading) return Slverr;
          for (int i = 0; i < 8; i++) if (strb[i]) itcm[base+i] = data[8*i+:8];
          return Okay;
        end
        TargetDtcm: begin
          if (base >= poison_lo && base < poison_hi) return Slverr;
          for (int i = 0; i < 8; i++) if (strb[i]) dtcm[base+i-DtcmBase] = data[8*i+:8];
          return Okay;
        end
        default: begin
          bit [15:0] offset = base[15:0];
          for (int l = 0; l < 2; l++) begin
            bit [3:0] lane = strb[4*l+:4];
            if (lane != 0 && (lane != 4'hf || !host_known(offset + 16'(4 * l)))) return Slverr;
          end
          for (int l = 0; l < 2; l++) begin
            if (strb[4*l+:4] != 0) host_reg_write(offset + 16'(4 * l), data[32*l+:32]);
          end
          return Okay;
        end
      endcase
    endfunction

    // READ BEAT
    // The mask marks the byte lanes that the beat transfers.
    function bit [1:0] read_beat(bit [31:0] addr, int size, output bit [63:0] data,
                                 output bit [7:0] mask);
      int region;
      bit [31:0] base = {addr[31:3], 3'b000};
      bit [31:0] container = addr & ~((32'd1 << size) - 1);
      target_e t = target(base, region);
      data = 0;
      mask = 0;
      for (bit [31:0] b = addr; b < container + (32'd1 << size); b++) mask[b[2:0]] = 1'b1;
      case (t)
        TargetNone: return Decerr;
        TargetItcm, TargetDtcm: begin
          if (base >= poison_lo && base < poison_hi) return Slverr;
          for (int i = 0; i < 8; i++) data[8*i+:8] = mem_read(base + i);
          return Okay;
        end
        default: begin
          for (int l = 0; l < 2; l++) begin
            if (mask[4*l+:4] != 0 && !host_known(base[15:0] + 16'(4 * l))) return Slverr;
          end
          for (int l = 0; l < 2; l++) data[32*l+:32] = host_reg_read(base[15:0] + 16'(4 * l));
          return Okay;
        end
      endcase
    endfunction

    // COMMANDS
    function int pc_region();
      int region;
      if (!(core_runs || core_resetting)) return -1;
      if (target(committed_pc, region) != TargetItcm) return -1;
      return region;
    endfunction

    function bit region_exists(bit [31:0] r);
      return r < 4 || (r == 4 && itcm_ways > 0);
    endfunction

    function int region_bytes(int r);
      return (r < 4) ? ItcmRegionBytes : itcm_ways * WayBytes;
    endfunction

    // Outcome of a command started now, applied to the model at its end
    function int command_result(bit [31:0] code);
      bit [7:0] c = code[7:0];
      case (c)
        OvlLoad: begin
          if (!region_exists(
                  arg[0]
              ) || arg[1] % 16 != 0 || arg[2] % 16 != 0 || arg[2] > region_bytes(
                  int'(arg[0])
              ))
            return ErrBadArg;
          if (pc_region() == int'(arg[0])) return ErrRegionInUse;
          if (ovl_open) return ErrBusy;
          return ErrOk;
        end
        OvlCommit: begin
          if (!region_exists(arg[0])) return ErrBadArg;
          if (ovl_result[arg[0]] != ErrOk) return ovl_result[arg[0]];
          if (region_state[arg[0]] == Live) return ErrRegionState;
          return ErrOk;
        end
        Repart: begin
          if (arg[0] > 3) return ErrBadArg;
          if (pc_region() == 4) return ErrRegionInUse;
          if (ovl_open && ovl_region == 4) return ErrBusy;
          return ErrOk;
        end
        MpuCommit: return (arg[0] > 1) ? ErrBadArg : ErrOk;
        DmaAbort:  return (arg[0] > 7) ? ErrBadArg : ErrOk;
        default:   return ErrBadCommand;
      endcase
    endfunction

    // A write to CMD starts a command or is refused. Returns the expected
    // error code, or -1 for a refused write.
    function int command_write(bit [31:0] code);
      int result;
      if (busy) begin
        refused = 1;
        return -1;
      end
      cmd = {24'd0, code[7:0]};
      busy = 1;
      done = 0;
      refused = 0;
      err = 0;
      result = command_result(code);
      return result;
    endfunction

    function void command_end(int result);
      busy = 0;
      done = 1;
      err  = 8'(result);
      if (cmd == OvlCommit && result == ErrOk) region_state[arg[0]] = Live;
      if (cmd == OvlCommit && result == ErrAborted) ovl_result[arg[0]] = ErrOk;
      if (cmd == OvlLoad && result == ErrOk) begin
        region_state[arg[0]] = Loading;
        ovl_open = 1;
        ovl_region = int'(arg[0]);
        ovl_channel = int'(ovl_ch);
        ovl_result[arg[0]] = ErrOk;
      end
      if (cmd == DmaAbort && result == ErrOk && ovl_open && int'(arg[0]) == ovl_channel) begin
        ovl_open = 0;
        ovl_result[ovl_region] = ErrAborted;
      end
      if (cmd == Repart && result == ErrOk && int'(arg[0]) != itcm_ways) begin
        itcm_ways = int'(arg[0]);
        region_state[4] = Loading;
      end
    endfunction

    function void write_run();
      if (core_held) begin
        core_held = 0;
        core_runs = 1;
      end
    endfunction

  endclass

endpackage
