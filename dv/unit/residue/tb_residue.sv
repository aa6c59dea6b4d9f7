module tb_residue;

  import vdf_pkg::*;
  import vdf_residue_pkg::*;

  localparam int MAX_DIGITS = 70;
  localparam int NUM_CODES = 2;
  localparam int NUM_FUNCTIONS = 5;
  localparam string FUNCTION_NAME[NUM_FUNCTIONS] = '{
      "add",
      "sub",
      "mul",
      "neg",
      "fold"
  };
  // size of each function's input domain, so that a short vector file cannot pass
  localparam int FUNCTION_DOMAIN[NUM_FUNCTIONS] = '{81, 81, 81, 9, 18};

  logic     [4*MAX_DIGITS-1:0] digits  [NUM_CODES][MAX_DIGITS+1];
  residue_t                    residues[NUM_CODES][MAX_DIGITS+1];

  for (genvar code = 0; code < NUM_CODES; code++) begin : g_code
    for (genvar count = 1; count <= MAX_DIGITS; count++) begin : g_count
      vdf_residue #(
          .NUM_DIGITS(count),
          .CODE_4221 (code == 1)
      ) u_residue (
          .i_digits (digits[code][count][4*count-1:0]),
          .o_residue(residues[code][count])
      );
    end
  end

  int passed;
  int failed;
  int tree_checks[NUM_CODES][MAX_DIGITS+1];
  int function_checks[NUM_FUNCTIONS];

  task automatic fail(string message);
    failed++;
    if (failed <= 20) $display("tb_residue: FAIL %s", message);
  endtask

  function automatic residue_t function_result(int index, int a, int b);
    case (index)
      0: return mod9_add(residue_t'(a), residue_t'(b));
      1: return mod9_sub(residue_t'(a), residue_t'(b));
      2: return mod9_mul(residue_t'(a), residue_t'(b));
      3: return mod9_neg(residue_t'(a));
      default: return mod9_fold((RESIDUE_W + 1)'(a));
    endcase
  endfunction

  // every instance takes its next vector in the same step
  typedef struct {
    logic [4*MAX_DIGITS-1:0] field;
    residue_t                expected;
    int                      line;
  } tree_vector_t;

  tree_vector_t tree_queue[NUM_CODES][MAX_DIGITS+1][$];

  task automatic read_tree(string line, int number);
    int code;
    int count;
    int expected;
    logic [4*MAX_DIGITS-1:0] field;
    if ($sscanf(
            line, "T %d %d %h %d", code, count, field, expected
        ) != 4 || code < 0 || code >= NUM_CODES || count < 1 || count > MAX_DIGITS) begin
      fail($sformatf("line %0d: cannot read '%s'", number, line));
      return;
    end
    tree_queue[code][count].push_back('{field, residue_t'(expected), number});
  endtask

  task automatic run_trees();
    tree_vector_t current[NUM_CODES][MAX_DIGITS+1];
    logic         live   [NUM_CODES][MAX_DIGITS+1];
    logic         more;
    do begin
      more = 1'b0;
      for (int code = 0; code < NUM_CODES; code++)
      for (int count = 1; count <= MAX_DIGITS; count++) begin
        live[code][count] = tree_queue[code][count].size() > 0;
        if (live[code][count]) begin
          current[code][count] = tree_queue[code][count].pop_front();
          digits[code][count] = current[code][count].field;
          more = 1'b1;
        end
      end
      #1;

      for (int code = 0; code < NUM_CODES; code++)
      for (int count = 1; count <= MAX_DIGITS; count++) begin
        if (!live[code][count]) continue;
        tree_checks[code][count]++;
        if (residues[code][count] === current[code][count].expected) passed++;
        else
          fail($sformatf(
               "line %0d: %0s, %0d digits %h: residue %0d, expected %0d",
               current[code][count].line,
               code == 1 ? "4221" : "BCD",
               count,
               current[code][count].field,
               residues[code][count],
               current[code][count].expected
               ));
      end
    end while (more);
  endtask

  task automatic check_function(string line, int number);
    string name;
    int a;
    int b;
    int expected;
    int index = -1;
    residue_t seen;
    if ($sscanf(line, "F %s %d %d %d", name, a, b, expected) != 4) begin
      fail($sformatf("line %0d: cannot read '%s'", number, line));
      return;
    end
    foreach (FUNCTION_NAME[i]) if (FUNCTION_NAME[i] == name) index = i;
    if (index < 0) begin
      fail($sformatf("line %0d: unknown function %0s", number, name));
      return;
    end
    seen = function_result(index, a, b);
    function_checks[index]++;
    if (seen === residue_t'(expected)) passed++;
    else
      fail($sformatf(
           "line %0d: %0s(%0d, %0d) = %0d, expected %0d", number, name, a, b, seen, expected));
  endtask

  initial begin
    string path;
    string line;
    int fd;
    int number;
    int tree_total;
    number = 0;
    tree_total = 0;
    foreach (digits[code, count]) digits[code][count] = '0;

    if (!$value$plusargs("vectors=%s", path)) fail("no +vectors= file given");
    else begin
      fd = $fopen(path, "r");
      if (fd == 0) fail({"cannot open ", path});
      else begin
        while ($fgets(
            line, fd
        ) > 0) begin
          number++;
          if (line.len() <= 1) continue;
          if (line[0] == "T") read_tree(line, number);
          else if (line[0] == "F") check_function(line, number);
          else fail($sformatf("line %0d: unknown record '%s'", number, line));
        end
        $fclose(fd);
        run_trees();
      end
    end

    // every instance and the whole domain of every function
    for (int code = 0; code < NUM_CODES; code++)
    for (int count = 1; count <= MAX_DIGITS; count++) begin
      tree_total += tree_checks[code][count];
      if (tree_checks[code][count] == 0)
        fail($sformatf("%0s with %0d digits never checked", code == 1 ? "4221" : "BCD", count));
    end
    foreach (function_checks[i])
    if (function_checks[i] != FUNCTION_DOMAIN[i])
      fail($sformatf(
           "%0s checked on %0d inputs, its domain has %0d",
           FUNCTION_NAME[i],
           function_checks[i],
           FUNCTION_DOMAIN[i]
           ));

    if (passed == 0) fail("nothing ran");
    $display("measure: %0d tree checks over %0d instances, %0d function checks", tree_total,
             NUM_CODES * MAX_DIGITS, function_checks.sum());
    $display("tb_residue: %0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1);
    $finish;
  end

endmodule
