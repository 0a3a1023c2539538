// Decoder of one issue slot, with immediate fusion and slot-unit checks.
module mz_decode
  import mz_pkg::*;
  import mz_issue_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    // Every unit takes the configuration, although this one has no option.
    parameter mz_cfg_t     Cfg  = MzDefaultCfg,
    // verilator lint_on UNUSEDPARAM
    parameter int unsigned Slot = 0
) (
    // verilator lint_off UNUSEDSIGNAL
    // P and E are consumed by the aligner.
    input  word_t                              word_i,
    // verilator lint_on UNUSEDSIGNAL
    input  addr_t                              pc_i,
    input  addr_t                              fallthrough_i,
    input  logic        [NumImmRegs-1:0][31:0] irf_i,          // before the bundle
    output mz_slot_op_t                        op_o,
    output logic                               illegal_o
);

  localparam reg_idx_t LinkReg = 5'd31;
  localparam logic [4:0] MaxAluLow = 5'd22;

  // FIELDS
  mz_major_e major;
  reg_idx_t rd;
  reg_idx_t ra;
  reg_idx_t rb;
  reg_idx_t rc;
  logic [9:0] fn;
  logic [2:0] fz;
  logic [11:0] imm12;
  word_t k_value;
  logic k_bad;

  assign major = mz_major_e'(word_i[29:25]);
  assign rd = word_i[24:20];
  assign ra = word_i[19:15];
  assign rb = word_i[14:10];
  assign rc = word_i[9:5];
  assign fn = word_i[9:0];
  assign fz = word_i[14:12];
  assign imm12 = word_i[11:0];

  // IMMEDIATE K
  always_comb begin
    k_bad = 1'b0;
    unique case (fz)
      3'd0: k_value = {{20{imm12[11]}}, imm12};
      3'd1: k_value = {20'b0, imm12};
      3'd4, 3'd5, 3'd6, 3'd7: k_value = {irf_i[fz[1:0]][31:12], imm12};
      default: begin
        k_value = '0;
        k_bad   = 1'b1;
      end
    endcase
  end

  // SYS FIELDS
  mz_sys_fn_e sys_fn;
  logic [CrIdxWidth-1:0] cr;
  logic [4:0] imm5;
  logic cr_readable;
  logic cr_writable;

  assign sys_fn = mz_sys_fn_e'(word_i[14:11]);
  assign cr = word_i[10:5];
  assign imm5 = word_i[4:0];
  assign cr_readable = (cr <= CrIlevel) || (cr >= CrAgFirst);
  assign cr_writable = (cr < CrIlevel) || (cr >= CrAgFirst);

  // DECODE
  logic unit_mul;
  logic unit_mem;
  logic unit_ctrl;
  logic bad;

  always_comb begin
    op_o      = '0;
    bad       = 1'b0;
    unit_mul  = 1'b0;
    unit_mem  = 1'b0;
    unit_ctrl = 1'b0;

    unique case (major)
      MajNop: begin
        bad = |word_i[24:0];
      end

      MajAlu: begin
        op_o.result = ResAlu;
        op_o.rd_we = 1'b1;
        op_o.rd = rd;
        op_o.read[PortA] = '{used: 1'b1, pair: 1'b0, idx: ra};
        op_o.alu_fn = mz_alu_fn_e'(fn[5:0]);
        if (fn[5] == 1'b0) begin
          op_o.read[PortB] = '{used: 1'b1, pair: 1'b0, idx: rb};
          bad = (fn[4:0] > MaxAluLow) || (|fn[9:6]);
          if (fn[5:0] == AluAbs) begin
            op_o.read[PortB] = '0;
            bad = bad || (|rb);
          end
        end else begin
          op_o.b_imm = 1'b1;
          op_o.imm   = {27'b0, rb};
          unique case (fn[5:0])
            AluSlli, AluSrli, AluSrai, AluSat: bad = |fn[9:6];
            AluShbi: begin
              op_o.imm = {{26{fn[6]}}, fn[6], rb};
              bad = |fn[9:7];
            end
            default: bad = 1'b1;
          endcase
        end
      end

      MajAddi, MajAndi, MajOri, MajXori, MajSlti, MajSltiu: begin
        op_o.result = ResAlu;
        op_o.rd_we = 1'b1;
        op_o.rd = rd;
        op_o.read[PortA] = '{used: 1'b1, pair: 1'b0, idx: ra};
        op_o.b_imm = 1'b1;
        op_o.imm = k_value;
        bad = k_bad;
        unique case (major)
          MajAddi: op_o.alu_fn = AluAdd;
          MajAndi: op_o.alu_fn = AluAnd;
          MajOri:  op_o.alu_fn = AluOr;
          MajXori: op_o.alu_fn = AluXor;
          MajSlti: op_o.alu_fn = AluSlt;
          default: op_o.alu_fn = AluSltu;
        endcase
      end

      MajMovi: begin
        op_o.result = ResImm;
        op_o.rd_we = 1'b1;
        op_o.rd = rd;
        op_o.b_imm = 1'b1;
        op_o.imm = k_value;
        bad = k_bad || (|ra);
      end

      MajMul: begin
        unit_mul = 1'b1;
        op_o.result = ResMul;
        op_o.rd_we = 1'b1;
        op_o.rd = rd;
        op_o.read[PortA] = '{used: 1'b1, pair: 1'b0, idx: ra};
        op_o.read[PortB] = '{used: 1'b1, pair: 1'b0, idx: rb};
        op_o.mul_fn = mz_mul_fn_e'(fn[2:0]);
        op_o.rd_pair = (fn[2:0] == MulWide) || (fn[2:0] == MulWideU);
        bad = (|fn[9:3]) || (fn[2:0] > MulWideU) || (op_o.rd_pair && rd[0]);
      end

      MajDmac: begin
        unit_mul = 1'b1;
        op_o.result = ResDmac;
        op_o.rd_we = 1'b1;
        op_o.rd = rd;
        op_o.read[PortA] = '{used: 1'b1, pair: 1'b1, idx: ra};
        op_o.read[PortB] = '{used: 1'b1, pair: 1'b0, idx: rb};
        op_o.read[PortC] = '{used: 1'b1, pair: 1'b0, idx: rd};
        op_o.acc_read = 1'b1;
        op_o.dmac_form = mz_dmac_form_e'(fn[9:6]);
        op_o.dmac_shift = fn[5:0];
        bad = ra[0] || (fn[9:6] > DmacSat);
      end

      MajDmul: begin
        unit_mul = 1'b1;
        op_o.result = ResDmac;
        op_o.rd_we = 1'b1;
        op_o.rd = rd;
        op_o.read[PortA] = '{used: 1'b1, pair: 1'b0, idx: ra};
        op_o.read[PortB] = '{used: 1'b1, pair: 1'b0, idx: rb};
        op_o.read[PortC] = '{used: 1'b1, pair: 1'b0, idx: rc};
        op_o.dmac_three = 1'b1;
        op_o.dmac_form = DmacSat;
        op_o.dmac_shift = {1'b0, fn[4:0]};
      end

      MajXsh: begin
        unit_mul = 1'b1;
        op_o.result = ResXsh;
        op_o.rd_we = 1'b1;
        op_o.rd = rd;
        op_o.xsh_op = mz_xsh_op_e'(fn[9:7]);
        op_o.xsh_amount = fn[4:0];
        op_o.xsh_pos = rb;
        op_o.xsh_len = {1'b0, fn[4:0]} + 6'd1;
        unique case (mz_xsh_op_e'(fn[9:7]))
          XshFsr, XshFsl: begin
            op_o.read[PortA] = '{used: 1'b1, pair: 1'b1, idx: ra};
            op_o.read[PortB] = '{used: 1'b1, pair: 1'b0, idx: rb};
            bad = ra[0] || (|fn[6:0]);
          end
          XshFsri, XshFsli: begin
            op_o.read[PortA] = '{used: 1'b1, pair: 1'b1, idx: ra};
            op_o.xsh_amount_imm = 1'b1;
            bad = ra[0] || (|rb) || (|fn[6:5]);
          end
          XshCls: begin
            op_o.read[PortA] = '{used: 1'b1, pair: 1'b0, idx: ra};
            bad = (|rb) || (|fn[6:0]);
          end
          default: begin
            op_o.read[PortA] = '{used: 1'b1, pair: 1'b0, idx: ra};
            if (fn[9:7] == XshIns) begin
              op_o.read[PortC] = '{used: 1'b1, pair: 1'b0, idx: rd};
            end
            bad = (|fn[6:5]) || ((7'(rb) + 7'(op_o.xsh_len)) > 7'd32);
          end
        endcase
      end

      MajLb, MajLbu, MajLh, MajLhu, MajLw, MajLd: begin
        unit_mem = 1'b1;
        op_o.result = ResLoad;
        op_o.rd_we = 1'b1;
        op_o.rd = rd;
        op_o.read[PortA] = '{used: 1'b1, pair: 1'b0, idx: ra};
        op_o.mem = 1'b1;
        op_o.imm = k_value;
        unique case (major)
          MajLb: begin
            op_o.size = Size8;
            op_o.sign = 1'b1;
          end
          MajLbu:  op_o.size = Size8;
          MajLh: begin
            op_o.size = Size16;
            op_o.sign = 1'b1;
          end
          MajLhu:  op_o.size = Size16;
          MajLw:   op_o.size = Size32;
          default: op_o.size = Size64;
        endcase
        op_o.rd_pair = (op_o.size == Size64);
        bad = k_bad || (op_o.rd_pair && rd[0]);
      end

      MajSb, MajSh, MajSw, MajSd: begin
        unit_mem = 1'b1;
        op_o.read[PortA] = '{used: 1'b1, pair: 1'b0, idx: ra};
        op_o.mem = 1'b1;
        op_o.store = 1'b1;
        op_o.imm = k_value;
        unique case (major)
          MajSb:   op_o.size = Size8;
          MajSh:   op_o.size = Size16;
          MajSw:   op_o.size = Size32;
          default: op_o.size = Size64;
        endcase
        op_o.read[PortC] = '{used: 1'b1, pair: (op_o.size == Size64), idx: rd};
        bad = k_bad || ((op_o.size == Size64) && rd[0]);
      end

      MajAgm: begin
        unit_mem = 1'b1;
        op_o.mem = 1'b1;
        op_o.use_ag = 1'b1;
        op_o.ag = word_i[19:17];
        op_o.store = word_i[16];
        bad = 1'b0;
        unique case (mz_agm_op_e'(word_i[16:13]))
          AgmLb: begin
            op_o.size = Size8;
            op_o.sign = 1'b1;
          end
          AgmLbu, AgmSb: op_o.size = Size8;
          AgmLh: begin
            op_o.size = Size16;
            op_o.sign = 1'b1;
          end
          AgmLhu, AgmSh: op_o.size = Size16;
          AgmLw, AgmSw: op_o.size = Size32;
          AgmLd, AgmSd: op_o.size = Size64;
          default: bad = 1'b1;
        endcase
        if (word_i[16]) begin
          op_o.read[PortC] = '{used: 1'b1, pair: (op_o.size == Size64), idx: rd};
        end else begin
          op_o.result  = ResLoad;
          op_o.rd_we   = 1'b1;
          op_o.rd      = rd;
          op_o.rd_pair = (op_o.size == Size64);
        end
        bad = bad || (|word_i[12:0]) || ((op_o.size == Size64) && rd[0]);
      end

      MajLih: begin
        op_o.imm_we = 1'b1;
        op_o.imm_idx = word_i[21:20];
        op_o.b_imm = 1'b1;
        op_o.imm = {word_i[19:0], 12'b0};
        bad = |word_i[24:22];
      end

      MajBr: begin
        unit_ctrl = 1'b1;
        op_o.branch = BrCond;
        op_o.cond = mz_cond_e'(word_i[24:22]);
        op_o.read[PortA] = '{used: 1'b1, pair: 1'b0, idx: word_i[21:17]};
        op_o.read[PortB] = '{used: 1'b1, pair: 1'b0, idx: word_i[16:12]};
        op_o.target = pc_i + {{18{word_i[11]}}, word_i[11:0], 2'b00};
        bad = (word_i[24:22] > CondGeu);
      end

      MajJ, MajCall: begin
        unit_ctrl   = 1'b1;
        op_o.branch = (major == MajCall) ? BrCall : BrJump;
        op_o.target = pc_i + {{5{word_i[24]}}, word_i[24:0], 2'b00};
        if (major == MajCall) begin
          op_o.result = ResImm;
          op_o.rd_we = 1'b1;
          op_o.rd = LinkReg;
          op_o.b_imm = 1'b1;
          op_o.imm = fallthrough_i;
        end
      end

      MajSys: begin
        unit_ctrl = 1'b1;
        op_o.sys = 1'b1;
        op_o.sys_fn = sys_fn;
        op_o.cr = cr;
        op_o.imm_idx = imm5[1:0];
        unique case (sys_fn)
          SysJr, SysCallr: begin
            op_o.branch = (sys_fn == SysCallr) ? BrCallr : BrJr;
            op_o.read[PortA] = '{used: 1'b1, pair: 1'b0, idx: ra};
            if (sys_fn == SysCallr) begin
              op_o.result = ResImm;
              op_o.rd_we = 1'b1;
              op_o.rd = LinkReg;
              op_o.b_imm = 1'b1;
              op_o.imm = fallthrough_i;
            end
            bad = (|rd) || (|cr) || (|imm5);
          end
          SysRet: begin
            op_o.branch = BrRet;
            op_o.read[PortA] = '{used: 1'b1, pair: 1'b0, idx: LinkReg};
            bad = |word_i[24:15] || (|cr) || (|imm5);
          end
          SysReti, SysRte, SysWfi, SysIsync, SysBkpt: begin
            op_o.supervisor = (sys_fn == SysReti) || (sys_fn == SysRte) || (sys_fn == SysWfi);
            bad = |word_i[24:15] || (|cr) || (|imm5);
          end
          SysTrap: begin
            op_o.trap_code = imm5;
            bad = |word_i[24:15] || (|cr);
          end
          SysMtc: begin
            op_o.supervisor = 1'b1;
            op_o.read[PortA] = '{used: 1'b1, pair: 1'b0, idx: ra};
            bad = (|rd) || (|imm5) || !cr_writable;
          end
          SysMfc: begin
            op_o.supervisor = 1'b1;
            op_o.result = ResMfc;
            op_o.rd_we = 1'b1;
            op_o.rd = rd;
            bad = (|ra) || (|imm5) || !cr_readable;
          end
          SysMti: begin
            op_o.read[PortA] = '{used: 1'b1, pair: 1'b0, idx: ra};
            op_o.imm_we = 1'b1;
            op_o.imm_from_a = 1'b1;
            bad = (|rd) || (|cr) || (|imm5[4:2]);
          end
          SysMfi: begin
            op_o.result = ResImm;
            op_o.rd_we = 1'b1;
            op_o.rd = rd;
            op_o.b_imm = 1'b1;
            op_o.imm = irf_i[imm5[1:0]];
            bad = (|ra) || (|cr) || (|imm5[4:2]);
          end
          default: bad = 1'b1;
        endcase
      end

      MajLoop: begin
        unit_ctrl = 1'b1;
        op_o.loop = 1'b1;
        op_o.loop_n = word_i[24];
        op_o.loop_imm = word_i[23];
        op_o.loop_count = word_i[22:13];
        op_o.loop_len = word_i[12:0];
        if (!word_i[23]) begin
          op_o.read[PortA] = '{used: 1'b1, pair: 1'b0, idx: word_i[22:18]};
        end
        bad = (word_i[12:0] == '0) || (!word_i[23] && (|word_i[17:13]));
      end

      default: bad = 1'b1;
    endcase
  end

  // SLOT UNITS
  logic unit_missing;

  always_comb begin
    unit_missing = 1'b0;
    if (unit_mul && (Slot == 2)) unit_missing = 1'b1;
    if (unit_mem && (Slot == 0)) unit_missing = 1'b1;
    if (unit_ctrl && (Slot != 2)) unit_missing = 1'b1;
  end

  assign illegal_o = bad || unit_missing;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (Slot < NumSlots)
    else $fatal(1, "mz_decode: Slot out of range");
  end

`endif

endmodule
