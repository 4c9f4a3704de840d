// Atomic word arithmetic
module sfl_amo_alu
  import sfl_pkg::*;
(
  input  mop_type_e mtype_i,
  input  amo_op_e   op_i,
  input  mem_size_e size_i,
  input  logic      upper_i,
  input  xdata_t    word_i,
  input  xdata_t    operand_i,
  output xdata_t    old_o,
  output xdata_t    word_o
);

  localparam int unsigned HalfW = XLEN / 2;

  logic               is_word;
  logic   [HalfW-1:0] old_half;
  xdata_t             old_signed;
  xdata_t             old_unsigned;
  xdata_t             operand_signed;
  xdata_t             operand_unsigned;
  logic               signed_less;
  logic               unsigned_less;
  xdata_t             value;

  // Take the addressed word or doubleword, extended both ways
  assign is_word = size_i == SIZE_W;
  assign old_half = upper_i ? word_i[XLEN-1:HalfW] : word_i[HalfW-1:0];
  assign old_signed = is_word ? XLEN'($signed(old_half)) : word_i;
  assign old_unsigned = is_word ? XLEN'(old_half) : word_i;
  assign operand_signed = is_word ? XLEN'($signed(operand_i[HalfW-1:0])) : operand_i;
  assign operand_unsigned = is_word ? XLEN'(operand_i[HalfW-1:0]) : operand_i;

  // Compare for MIN, MAX, MINU and MAXU
  assign signed_less = $signed(old_signed) < $signed(operand_signed);
  assign unsigned_less = old_unsigned < operand_unsigned;

  // Compute the value to store
  always_comb begin
    value = operand_i;
    if (mtype_i == MOP_AMO) begin
      unique case (op_i)
        AMO_ADD:  value = old_signed + operand_signed;
        AMO_XOR:  value = old_signed ^ operand_signed;
        AMO_AND:  value = old_signed & operand_signed;
        AMO_OR:   value = old_signed | operand_signed;
        AMO_MIN:  value = signed_less ? old_signed : operand_signed;
        AMO_MAX:  value = signed_less ? operand_signed : old_signed;
        AMO_MINU: value = unsigned_less ? old_signed : operand_signed;
        AMO_MAXU: value = unsigned_less ? operand_signed : old_signed;
        default:  value = operand_i;
      endcase
    end
  end

  // Place the value back into its doubleword
  always_comb begin
    if (!is_word) begin
      word_o = value;
    end else if (upper_i) begin
      word_o = {value[HalfW-1:0], word_i[HalfW-1:0]};
    end else begin
      word_o = {word_i[XLEN-1:HalfW], value[HalfW-1:0]};
    end
  end

  assign old_o = old_signed;

endmodule
