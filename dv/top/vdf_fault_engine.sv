module vdf_fault_engine
  import vdf_pkg::*;
  import vdf_fault_pkg::*;
(
    input logic i_clk
);

  // the table, with the declared width of each register for a cross-check
  initial begin
`define VDF_FAULT_ROW(REGISTER, WIDTH, GROUP, VALID, TAG) \
    rows.push_back('{name: `"REGISTER`", width: WIDTH, declared_width: $bits(REGISTER), group: GROUP});
`include "vdf_fault_table.svh"
`undef VDF_FAULT_ROW
    foreach (rows[r]) begin
      rows[r].name = rows[r].name.substr(4, rows[r].name.len() - 1);
      row_valid.push_back(1'b0);
      row_tag.push_back('0);
    end
  end

  function automatic fault_value_t value_of(int target);
    int row = 0;
`define VDF_FAULT_ROW(REGISTER, WIDTH, GROUP, VALID, TAG) \
    if (row == target) return VALUE_W'(REGISTER); \
    row++;
`include "vdf_fault_table.svh"
`undef VDF_FAULT_ROW
    return '0;
  endfunction

  function automatic void sample();
    int row = 0;
`define VDF_FAULT_ROW(REGISTER, WIDTH, GROUP, VALID, TAG) \
    row_valid[row] = bit'(VALID); \
    row_tag[row] = tag_t'(TAG); \
    row++;
`include "vdf_fault_table.svh"
`undef VDF_FAULT_ROW
  endfunction

  // a streaming target takes a scalar, a vector, a struct field and an enum alike
  function automatic void invert(int target, int bit_index);
    int row = 0;
`define VDF_FAULT_ROW(REGISTER, WIDTH, GROUP, VALID, TAG) \
    if (row == target) {>>{REGISTER}} = $bits(REGISTER)'(REGISTER) ^ ($bits(REGISTER)'(1) << bit_index); \
    row++;
`include "vdf_fault_table.svh"
`undef VDF_FAULT_ROW
  endfunction

  // sample in the testbench's own slot after the rising edge, to add no time step
  always @(posedge i_clk) begin
    if (enabled) begin
      #1;
      sample();
      if (watch_row >= 0) watch_trace.push_back(value_of(watch_row));
    end
  end

  // The flip is made without a delay, so it runs in the clocked region of the falling edge after
  // the testbench has observed the cycle. A delayed flip adds a time step and moves the fan-out of
  // every table register into the active region, which makes the campaigns about four times slower.
  always @(negedge i_clk) begin
    fault_flip_t flip;
    fault_value_t mask;
    while (requests.size() > 0) begin
      flip = requests.pop_front();
      sample();
      mask = (fault_value_t'(1) << rows[flip.row].width) - 1;
      flip.flipped = row_valid[flip.row] && row_tag[flip.row] == flip.tag &&
          flip.bit_index < rows[flip.row].width;
      flip.old_value = value_of(flip.row) & mask;
      if (flip.flipped) invert(flip.row, flip.bit_index);
      flip.new_value = value_of(flip.row) & mask;
      flips.push_back(flip);
    end
  end

endmodule
