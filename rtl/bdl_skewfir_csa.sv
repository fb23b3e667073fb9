// Carry-save reduction of a set of rows to two rows of the same sum.
module bdl_skewfir_csa #(
    parameter int WIDTH = 32,
    parameter int ROWS  = 3
) (
    input  logic [ROWS-1:0][WIDTH-1:0] rows,
    output logic [     1:0][WIDTH-1:0] sum_rows  // modulo 2^WIDTH
);

  // TREE SHAPE
  // Every level turns each group of three rows into two, and the rows left
  // over pass through. The rows of all levels sit in one flat array.
  function automatic int level_rows(int level);
    int count;
    count = ROWS;
    for (int step = 0; step < level; step++) count -= count / 3;
    return count;
  endfunction

  function automatic int count_levels();
    int level;
    level = 0;
    while (level_rows(level) > 2) level++;
    return level;
  endfunction

  function automatic int level_base(int level);
    int base;
    base = 0;
    for (int step = 0; step < level; step++) base += level_rows(step);
    return base;
  endfunction

  localparam int LEVELS = count_levels();
  localparam int TREE_ROWS = level_base(LEVELS) + 2;

  logic [TREE_ROWS-1:0][WIDTH-1:0] tree_row;

  // LEVELS
  assign tree_row[ROWS-1:0] = rows;

  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int IN_BASE = level_base(level);
    localparam int OUT_BASE = level_base(level + 1);
    localparam int IN_ROWS = level_rows(level);
    localparam int GROUPS = IN_ROWS / 3;

    for (genvar group = 0; group < GROUPS; group++) begin : g_group
      logic [WIDTH-1:0] first;
      logic [WIDTH-1:0] second;
      logic [WIDTH-1:0] third;
      logic [WIDTH-1:0] majority;
      assign first = tree_row[IN_BASE+3*group];
      assign second = tree_row[IN_BASE+3*group+1];
      assign third = tree_row[IN_BASE+3*group+2];
      assign majority = (first & second) | (first & third) | (second & third);
      assign tree_row[OUT_BASE+2*group] = first ^ second ^ third;
      assign tree_row[OUT_BASE+2*group+1] = majority << 1;
    end

    for (genvar rest = 3 * GROUPS; rest < IN_ROWS; rest++) begin : g_pass
      assign tree_row[OUT_BASE+2*GROUPS+rest-3*GROUPS] = tree_row[IN_BASE+rest];
    end
  end

  assign sum_rows = tree_row[TREE_ROWS-1-:2];

endmodule
