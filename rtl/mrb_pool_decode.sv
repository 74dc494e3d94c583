module mrb_pool_decode
  import mrb_pkg::*;
#(
    parameter int unsigned Slots = 64
) (
    input  logic              valid,
    input  slot_t             slot,
    output logic  [Slots-1:0] hit
);

  localparam int unsigned LowWidth = SlotWidth / 2;
  localparam int unsigned HighWidth = SlotWidth - LowWidth;
  localparam int unsigned LowSlots = 1 << LowWidth;
  localparam int unsigned HighSlots = 1 << HighWidth;

  logic [ LowSlots-1:0] low;
  logic [HighSlots-1:0] high;

  // two predecodes and an AND per slot, so no slot bit or valid drives 64 gates
  always_comb begin
    for (int index = 0; index < LowSlots; index++) begin
      low[index] = slot[LowWidth-1:0] == LowWidth'(index);
    end
    for (int index = 0; index < HighSlots; index++) begin
      high[index] = valid && slot[SlotWidth-1:LowWidth] == HighWidth'(index);
    end
    for (int index = 0; index < Slots; index++) begin
      hit[index] = high[index/LowSlots] && low[index%LowSlots];
    end
  end

endmodule
