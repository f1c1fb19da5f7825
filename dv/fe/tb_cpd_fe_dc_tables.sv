// =============================================================================
// tb_cpd_fe_dc_tables.sv : every entry of the DC gain tables
// =============================================================================

module tb_cpd_fe_dc_tables;

  localparam int unsigned OffsetIndexW = 8;
  localparam int unsigned TurnIndexW = 10;

  logic        [OffsetIndexW-1:0] offset_index;
  logic signed [            15:0] offset_i;
  logic signed [            15:0] offset_q;
  logic        [  TurnIndexW-1:0] turn_index;
  logic signed [            15:0] turn_i;
  logic signed [            15:0] turn_q;
  int                             dump;
  int                             read_i;
  int                             read_q;

  cpd_fe_dc_offset_rom u_offset_rom (
      .index  (offset_index),
      .value_i(offset_i),
      .value_q(offset_q)
  );

  cpd_fe_dc_turn_rom u_turn_rom (
      .index  (turn_index),
      .value_i(turn_i),
      .value_q(turn_q)
  );

  // The generator compares the dump with the tables it computes
  initial begin
    dump = $fopen("fe_dc_tables.txt", "w");
    offset_index = '0;
    turn_index = '0;
    for (int index = 0; index < (1 << OffsetIndexW); index++) begin
      offset_index = OffsetIndexW'(index);
      #1;
      read_i = int'(offset_i);
      read_q = int'(offset_q);
      $fdisplay(dump, "offset %0d %0d %0d", index, read_i, read_q);
    end
    for (int index = 0; index < (1 << TurnIndexW); index++) begin
      turn_index = TurnIndexW'(index);
      #1;
      read_i = int'(turn_i);
      read_q = int'(turn_q);
      $fdisplay(dump, "turn %0d %0d %0d", index, read_i, read_q);
    end
    $fclose(dump);
    $display("TEST PASS");
    $finish;
  end

endmodule
