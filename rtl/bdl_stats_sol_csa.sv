// Carry-save reduction of a set of rows to two rows of the same sum.
module bdl_stats_sol_csa #(
    parameter int WIDTH = 22,
    parameter int ROWS  = 3
) (
    input  logic [WIDTH-1:0] rows    [ROWS],
    output logic [WIDTH-1:0] sum_rows[   2]   // modulo 2^WIDTH
);

  // TREE SHAPE
  // Every level turns each group of three rows into two, and the rows left
  // over pass through.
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

  localparam int LEVELS = count_levels();

  if (ROWS < 2) begin : g_rows_check
    $error("bdl_stats_sol_csa: needs two rows or more, got %0d", ROWS);
  end

  // LEVELS
  // Each level has its own array, so that no array feeds itself.
  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    localparam int LEVEL_ROWS = level_rows(level);
    logic [WIDTH-1:0] row[LEVEL_ROWS];

    if (level == 0) begin : g_input
      assign row = rows;
    end else begin : g_reduce
      localparam int IN_ROWS = level_rows(level - 1);
      localparam int GROUPS = IN_ROWS / 3;

      for (genvar group = 0; group < GROUPS; group++) begin : g_group
        logic [WIDTH-1:0] first;
        logic [WIDTH-1:0] second;
        logic [WIDTH-1:0] third;
        assign first = g_level[level-1].row[3*group];
        assign second = g_level[level-1].row[3*group+1];
        assign third = g_level[level-1].row[3*group+2];
        assign row[2*group] = first ^ second ^ third;
        assign row[2*group+1] = ((first & second) | (third & (first | second))) << 1;
      end

      for (genvar rest = 3 * GROUPS; rest < IN_ROWS; rest++) begin : g_pass
        assign row[2*GROUPS+rest-3*GROUPS] = g_level[level-1].row[rest];
      end
    end
  end

  assign sum_rows[0] = g_level[LEVELS].row[0];
  assign sum_rows[1] = g_level[LEVELS].row[1];

endmodule
