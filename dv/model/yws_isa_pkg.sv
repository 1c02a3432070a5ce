// ============================================================================
// yws_isa_pkg.sv : test micro-op semantics shared by pipe models and model
// ============================================================================

package yws_isa_pkg;

  import yws_pkg::*;

  // ==========================================================================
  // Test opcodes
  // ==========================================================================

  typedef enum logic [OPCODE_W-1:0] {
    ALU_MOV    = 6'd0,
    ALU_ADD    = 6'd1,
    ALU_SUB    = 6'd2,
    ALU_AND    = 6'd3,
    ALU_OR     = 6'd4,
    ALU_XOR    = 6'd5,
    ALU_MAD    = 6'd6,
    ALU_ADDI   = 6'd7,
    ALU_LANEID = 6'd8,
    ALU_WARPID = 6'd9,
    ALU_SLT    = 6'd10,
    ALU_SEQ    = 6'd11,
    ALU_SHL    = 6'd12,
    ALU_SHR    = 6'd13
  } alu_op_e;

  typedef enum logic [OPCODE_W-1:0] {
    SFU_RCP  = 6'd0,
    SFU_ROT  = 6'd1,
    SFU_HASH = 6'd2
  } sfu_op_e;

  typedef enum logic [OPCODE_W-1:0] {
    LDST_LOAD         = 6'd0,
    LDST_STORE        = 6'd1,
    LDST_LOAD_SHARED  = 6'd2,
    LDST_STORE_SHARED = 6'd3
  } ldst_op_e;

  // ==========================================================================
  // Semantics
  // ==========================================================================

  function automatic word_t alu_eval(input logic [OPCODE_W-1:0] opcode, input word_t a,
                                     input word_t b, input word_t c, input word_t imm,
                                     input int lane, input int warp);
    case (opcode)
      ALU_MOV:    return imm;
      ALU_ADD:    return a + b;
      ALU_SUB:    return a - b;
      ALU_AND:    return a & b;
      ALU_OR:     return a | b;
      ALU_XOR:    return a ^ b;
      ALU_MAD:    return a * b + c;
      ALU_ADDI:   return a + imm;
      ALU_LANEID: return word_t'(lane);
      ALU_WARPID: return word_t'(warp);
      ALU_SLT:    return word_t'(a < b);
      ALU_SEQ:    return word_t'(a == b);
      ALU_SHL:    return a << b[4:0];
      ALU_SHR:    return a >> b[4:0];
      default:    return a ^ b ^ c ^ imm ^ word_t'(opcode);
    endcase
  endfunction

  function automatic word_t sfu_eval(input logic [OPCODE_W-1:0] opcode, input word_t a,
                                     input word_t b, input word_t c);
    case (opcode)
      SFU_RCP:  return ~a ^ 32'h5A5A_5A5A;
      SFU_ROT:  return {a[24:0], a[31:25]} + b;
      SFU_HASH: return (a * 32'h9E37_79B1) ^ (b + c);
      default:  return a + b + c + word_t'(opcode);
    endcase
  endfunction

  function automatic bit ldst_is_store(input logic [OPCODE_W-1:0] opcode);
    return opcode == LDST_STORE || opcode == LDST_STORE_SHARED;
  endfunction

  // Private operations address a 256-word window of each thread, so random
  // programs never race between threads. Shared operations see one 4,096-word
  // memory common to all threads.
  function automatic longint unsigned ldst_address(input logic [OPCODE_W-1:0] opcode,
                                                   input word_t a, input word_t imm, input int lane,
                                                   input int warp);
    word_t sum;
    sum = a + imm;
    if (opcode == LDST_LOAD_SHARED || opcode == LDST_STORE_SHARED) begin
      return 64'h1_0000_0000 | longint'(sum[11:0]);
    end
    return (longint'(warp) << 16) | (longint'(lane) << 8) | longint'(sum[7:0]);
  endfunction

  // Value of a word never stored
  function automatic word_t mem_initial(input longint unsigned address);
    logic [63:0] x;
    x = address * 64'h9E37_79B9_7F4A_7C15;
    return x[63:32] ^ x[31:0];
  endfunction

endpackage
