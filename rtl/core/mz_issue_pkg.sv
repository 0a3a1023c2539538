// Decoded operations and bypass selects shared by mz_issue and mz_exu.
package mz_issue_pkg;

  import mz_pkg::*;

  // PORTS AND WRITERS
  localparam int unsigned NumPorts = 3;  // read ports per slot
  localparam int unsigned PortA = 0;
  localparam int unsigned PortB = 1;
  localparam int unsigned PortC = 2;
  localparam int unsigned NumStages = 3;  // EX1, EX2, EX3
  localparam int unsigned NumWriters = NumStages * NumSlots;
  localparam int unsigned NumMulSlots = 2;  // slots 0 and 1
  localparam int unsigned TagWidth = 2;
  localparam int unsigned SlotIdxWidth = 2;

  typedef logic [TagWidth-1:0] tag_t;

  // DECODED OPERATION
  // Result source of an operation, which also fixes its latency
  typedef enum logic [2:0] {
    ResNone = 3'd0,
    ResAlu  = 3'd1,
    ResXsh  = 3'd2,
    ResImm  = 3'd3,  // operand B passed through (MOVI, MFI, link)
    ResLoad = 3'd4,
    ResMul  = 3'd5,
    ResMfc  = 3'd6,
    ResDmac = 3'd7
  } mz_result_e;

  typedef enum logic [2:0] {
    BrNone  = 3'd0,
    BrCond  = 3'd1,
    BrJump  = 3'd2,
    BrCall  = 3'd3,
    BrJr    = 3'd4,
    BrCallr = 3'd5,
    BrRet   = 3'd6
  } mz_branch_e;

  typedef struct packed {
    logic     used;
    logic     pair;
    reg_idx_t idx;
  } mz_read_t;

  typedef struct packed {
    mz_result_e              result;
    logic                    rd_we;
    logic                    rd_pair;
    reg_idx_t                rd;
    mz_read_t [NumPorts-1:0] read;
    logic                    acc_read;        // port C is a DMAC accumulator
    logic                    b_imm;           // operand B is imm
    word_t                   imm;
    mz_alu_fn_e              alu_fn;
    mz_mul_fn_e              mul_fn;
    mz_dmac_form_e           dmac_form;
    logic                    dmac_three;      // DMUL
    logic [5:0]              dmac_shift;
    mz_xsh_op_e              xsh_op;
    logic                    xsh_amount_imm;
    logic [4:0]              xsh_amount;
    logic [4:0]              xsh_pos;
    logic [5:0]              xsh_len;
    logic                    mem;
    logic                    store;
    mz_size_e                size;
    logic                    sign;
    logic                    use_ag;
    logic [2:0]              ag;
    mz_branch_e              branch;
    mz_cond_e                cond;
    addr_t                   target;
    logic                    sys;
    mz_sys_fn_e              sys_fn;
    logic [CrIdxWidth-1:0]   cr;
    logic                    supervisor;
    logic [4:0]              trap_code;
    logic                    imm_we;          // LIH or MTI
    logic                    imm_from_a;      // MTI
    logic [1:0]              imm_idx;
    logic                    loop;
    logic                    loop_n;
    logic                    loop_imm;
    logic [9:0]              loop_count;
    logic [12:0]             loop_len;
  } mz_slot_op_t;

  // ISSUE AND BYPASS
  // Bundle fields that travel with the operations
  typedef struct packed {
    addr_t      pc;
    logic [1:0] len;
    addr_t      fallthrough;
    logic       pred_taken;
    addr_t      pred_target;
    tag_t       tag;
    mz_loop_count_t [1:0] loop;     // fetch's loop counts before the bundle
  } mz_issue_info_t;

  // Operand source of one 32-bit half of a read port
  typedef struct packed {
    logic [NumWriters-1:0] writer;  // one-hot, index stage * NumSlots + slot
    logic                  rf;
    logic                  upper;   // take bits 63:32 of the writer result
  } mz_bypass_select_t;

  // DMAC accumulator that an older DMAC still in flight will provide
  typedef struct packed {
    logic                    pending;
    tag_t                    tag;
    logic [SlotIdxWidth-1:0] slot;
  } mz_acc_late_t;

endpackage
