// Far atomic ALU. It takes the operand lanes of one atomic out of the write
// data, applies the operation to the memory operand in the line and returns
// the line with the new value, the bytes it covers and the old value. A CAS
// carries its compare value at the operand offset and the swap value in the
// next operand-size lanes; the swap is stored only on a match.
module kn_amo_alu
  import kn_pkg::*;
(
    input  kn_amo_t                 amo_i,
    input  logic    [KN_DATA_W-1:0] line_i,
    input  logic    [KN_DATA_W-1:0] wdata_i,
    output logic    [KN_DATA_W-1:0] line_o,
    output logic    [KN_STRB_W-1:0] strb_o,
    output logic    [KN_GRAN_W-1:0] old_o
);

  localparam int unsigned HalfW = KN_GRAN_W / 2;
  localparam int unsigned GranBytes = KN_GRAN_W / 8;
  localparam int unsigned GranIdxW = $clog2(KN_GRANS);

  logic [GranIdxW-1:0] gran;
  logic [GranIdxW-1:0] swap_gran;
  logic upper;
  logic is_signed;
  logic [KN_GRAN_W-1:0] mem_gran;
  logic [KN_GRAN_W-1:0] op_gran;
  logic [KN_GRAN_W-1:0] swap_src;
  logic [KN_GRAN_W-1:0] old_value;
  logic [KN_GRAN_W-1:0] operand;
  logic [KN_GRAN_W-1:0] compare;
  logic [KN_GRAN_W-1:0] swap;
  logic [KN_GRAN_W:0] old_ext;
  logic [KN_GRAN_W:0] operand_ext;
  logic old_less;
  logic [KN_GRAN_W-1:0] result;
  logic [KN_GRAN_W-1:0] new_gran;
  logic active;

  assign gran = amo_i.offset[KN_OFFS_W-1:3];
  assign swap_gran = gran | GranIdxW'(1);
  assign upper = amo_i.offset[2];
  assign mem_gran = line_i[gran*KN_GRAN_W+:KN_GRAN_W];
  assign op_gran = wdata_i[gran*KN_GRAN_W+:KN_GRAN_W];
  assign swap_src = wdata_i[swap_gran*KN_GRAN_W+:KN_GRAN_W];
  assign is_signed = (amo_i.op == KN_AMO_SMIN) || (amo_i.op == KN_AMO_SMAX);
  assign active = (amo_i.op >= KN_AMO_ADD) && (amo_i.op <= KN_AMO_XOR);

  // Operand lanes
  always_comb begin
    if (amo_i.dw) begin
      old_value = mem_gran;
      operand = op_gran;
      compare = op_gran;
      swap = swap_src;
    end else begin
      old_value = {{HalfW{1'b0}}, upper ? mem_gran[KN_GRAN_W-1:HalfW] : mem_gran[HalfW-1:0]};
      operand = {{HalfW{1'b0}}, upper ? op_gran[KN_GRAN_W-1:HalfW] : op_gran[HalfW-1:0]};
      compare = {{HalfW{1'b0}}, op_gran[HalfW-1:0]};
      swap = {{HalfW{1'b0}}, op_gran[KN_GRAN_W-1:HalfW]};
    end
  end

  // Signed compares widen by the operand sign bit
  always_comb begin
    if (amo_i.dw) begin
      old_ext = {is_signed && old_value[KN_GRAN_W-1], old_value};
      operand_ext = {is_signed && operand[KN_GRAN_W-1], operand};
    end else begin
      old_ext = {{(HalfW + 1) {is_signed && old_value[HalfW-1]}}, old_value[HalfW-1:0]};
      operand_ext = {{(HalfW + 1) {is_signed && operand[HalfW-1]}}, operand[HalfW-1:0]};
    end
  end

  assign old_less = $signed(old_ext) < $signed(operand_ext);

  always_comb begin
    unique case (amo_i.op)
      KN_AMO_ADD: result = old_value + operand;
      KN_AMO_SWAP: result = operand;
      KN_AMO_CAS: result = (old_value == compare) ? swap : old_value;
      KN_AMO_SMIN, KN_AMO_UMIN: result = old_less ? old_value : operand;
      KN_AMO_SMAX, KN_AMO_UMAX: result = old_less ? operand : old_value;
      KN_AMO_AND: result = old_value & operand;
      KN_AMO_OR: result = old_value | operand;
      KN_AMO_XOR: result = old_value ^ operand;
      default: result = old_value;
    endcase
  end

  // Result back into its lanes
  always_comb begin
    if (amo_i.dw) begin
      new_gran = result;
    end else if (upper) begin
      new_gran = {result[HalfW-1:0], mem_gran[HalfW-1:0]};
    end else begin
      new_gran = {mem_gran[KN_GRAN_W-1:HalfW], result[HalfW-1:0]};
    end
  end

  always_comb begin
    line_o = line_i;
    strb_o = '0;
    if (active) begin
      line_o[gran*KN_GRAN_W+:KN_GRAN_W] = new_gran;
      if (amo_i.dw) begin
        strb_o[gran*GranBytes+:GranBytes] = '1;
      end else begin
        strb_o[amo_i.offset[KN_OFFS_W-1:2]*(GranBytes/2)+:(GranBytes/2)] = '1;
      end
    end
  end

  assign old_o = amo_i.dw ? old_value : {{HalfW{1'b0}}, old_value[HalfW-1:0]};

endmodule
