module tb_unpack;

  import vdf_pkg::*;

  typedef struct {
    int    start;
    int    valid_cycle;
    ctl_t  ctl;
    data_t opnd[NUM_SRC];
    string order;
    bit    drop;
    int    mask;
    dec_t  lane[NUM_SRC];
    int    line;
  } record_t;

  typedef struct {
    int start;
    int length;
  } reset_t;

  typedef struct {
    int   cycle;
    tag_t tag;
  } flush_t;

  logic                clk;
  logic                rst_n;
  logic                flush_valid;
  tag_t                flush_tag;
  logic                in_valid;
  ctl_t                in_ctl;
  data_t [NUM_SRC-1:0] in_opnd;
  logic                bid_en;
  logic  [        1:0] bid_sel;
  logic                out_valid;
  upk_t                out_upk;

  vdf_unpack u_unpack (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_flush_valid(flush_valid),
      .i_flush_tag  (flush_tag),
      .i_valid      (in_valid),
      .i_ctl        (in_ctl),
      .i_opnd       (in_opnd),
      .i_bid_en     (bid_en),
      .i_bid_sel    (bid_sel),
      .o_valid      (out_valid),
      .o_upk        (out_upk)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  record_t records    [$];
  reset_t  resets     [$];
  flush_t  flushes    [$];
  int      expected   [$];
  int      last_cycle;
  int      passed;
  int      failed;

  task automatic fail(int cycle, string message);
    failed++;
    if (failed <= 20) $display("tb_unpack: FAIL cycle %0d: %s", cycle, message);
  endtask

  function automatic string lane_text(dec_t lane);
    return $sformatf(
        "sign %0d cls %0d exp %0d coef %h noncanon %0d",
        lane.sign,
        lane.cls,
        lane.exp,
        lane.coef,
        lane.noncanon
    );
  endfunction

  task automatic load_vectors();
    string path;
    string text;
    int fd;
    int line_number;
    if (!$value$plusargs("vectors=%s", path)) begin
      fail(0, "no +vectors= file given");
      return;
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail(0, {"cannot open ", path});
      return;
    end
    while ($fgets(
        text, fd
    ) > 0) begin
      line_number++;
      case (text[0])
        "R": begin
          reset_t reset_event;
          void'($sscanf(text, "R %d %d", reset_event.start, reset_event.length));
          resets.push_back(reset_event);
        end
        "F": begin
          flush_t flush_event;
          int tag;
          void'($sscanf(text, "F %d %d", flush_event.cycle, tag));
          flush_event.tag = tag_t'(tag);
          flushes.push_back(flush_event);
        end
        "E": void'($sscanf(text, "E %d", last_cycle));
        "O": begin
          record_t record;
          int fields;
          int tag, cb_idx, op, d128, bid, rmode, dst_en, dst, hold, illegal, drop;
          int sign[NUM_SRC], cls[NUM_SRC], exponent[NUM_SRC], noncanon[NUM_SRC];
          coef_t coef[NUM_SRC];
          int_t  imm;
          fields = $sscanf(
              text,
              "O %d %d %d %d %d %d %d %d %d %h %d %d %h %h %h %s %d %d %d %d %d %h %d %d %d %d %h %d %d %d %d %h %d",
              record.start,
              tag,
              cb_idx,
              op,
              d128,
              bid,
              rmode,
              dst_en,
              dst,
              imm,
              hold,
              illegal,
              record.opnd[0],
              record.opnd[1],
              record.opnd[2],
              record.order,
              drop,
              record.mask,
              sign[0],
              cls[0],
              exponent[0],
              coef[0],
              noncanon[0],
              sign[1],
              cls[1],
              exponent[1],
              coef[1],
              noncanon[1],
              sign[2],
              cls[2],
              exponent[2],
              coef[2],
              noncanon[2]
          );
          if (fields != 33) begin
            fail(0, $sformatf("vector line %0d has %0d fields", line_number, fields));
            continue;
          end
          record.ctl = '0;
          record.ctl.tag = tag_t'(tag);
          record.ctl.cb_idx = cb_idx_t'(cb_idx);
          record.ctl.op = opcode_e'(op);
          record.ctl.d128 = d128[0];
          record.ctl.bid = bid[0];
          record.ctl.src_d128 = d128[0];
          record.ctl.src_bid = bid[0];
          record.ctl.rmode = rmode_e'(rmode);
          record.ctl.dst_en = dst_en[0];
          record.ctl.dst = reg_t'(dst);
          record.ctl.imm = imm;
          record.ctl.hold = 3'(hold);
          record.ctl.illegal = illegal[0];
          record.drop = drop[0];
          record.line = line_number;
          record.valid_cycle = record.start + (record.order == "-" ? 0 : record.order.len() - 1);
          for (int k = 0; k < NUM_SRC; k++) begin
            record.lane[k].sign = sign[k][0];
            record.lane[k].cls = cls_e'(cls[k]);
            record.lane[k].exp = exp_t'(exponent[k]);
            record.lane[k].coef = coef[k];
            record.lane[k].noncanon = noncanon[k][0];
          end
          records.push_back(record);
        end
        default: ;
      endcase
    end
    $fclose(fd);
  endtask

  function automatic bit in_reset(int cycle);
    foreach (resets[i]) begin
      if (cycle >= resets[i].start && cycle < resets[i].start + resets[i].length) return 1'b1;
    end
    return 1'b0;
  endfunction

  // drive one cycle; the record index advances past every record fully presented
  int next_record;
  int next_flush;

  task automatic drive(int cycle);
    rst_n = !in_reset(cycle);
    flush_valid = 1'b0;
    flush_tag = '0;
    in_valid = 1'b0;
    bid_en = 1'b0;
    bid_sel = '0;
    in_ctl = records.size() > 0 ? records[0].ctl : '0;
    for (int k = 0; k < NUM_SRC; k++) in_opnd[k] = {$urandom, $urandom, $urandom, $urandom};

    while (next_flush < flushes.size() && flushes[next_flush].cycle < cycle) next_flush++;
    if (next_flush < flushes.size() && flushes[next_flush].cycle == cycle) begin
      flush_valid = 1'b1;
      flush_tag   = flushes[next_flush].tag;
    end

    if (next_record < records.size() && records[next_record].start <= cycle) begin
      record_t record;
      int step;
      record = records[next_record];
      if (!rst_n) fail(cycle, $sformatf("vector line %0d presented in reset", record.line));
      step   = cycle - record.start;
      in_ctl = record.ctl;
      for (int k = 0; k < NUM_SRC; k++) in_opnd[k] = record.opnd[k];
      if (record.order != "-") begin
        bid_en  = 1'b1;
        bid_sel = 2'(record.order[step] - "0");
      end
      if (cycle == record.valid_cycle) begin
        in_valid = 1'b1;
        if (!record.drop) expected.push_back(next_record);
        next_record++;
      end
    end
  endtask

  task automatic check(int cycle);
    record_t record;
    if (!out_valid) return;
    if (expected.size() == 0) begin
      fail(cycle, $sformatf("unexpected record, tag %0d", out_upk.ctl.tag));
      return;
    end
    record = records[expected.pop_front()];
    if (cycle != record.valid_cycle + UNPACK_LAT) begin
      fail(cycle, $sformatf(
           "vector line %0d left in cycle %0d, expected %0d",
           record.line,
           cycle,
           record.valid_cycle + UNPACK_LAT
           ));
    end
    if (out_upk.ctl !== record.ctl || out_upk.raw_a !== record.opnd[0]
        || out_upk.raw_b !== record.opnd[1]) begin
      fail(cycle, $sformatf("vector line %0d: control or raw images differ", record.line));
    end else begin
      passed++;
    end
    for (int k = 0; k < NUM_SRC; k++) begin
      dec_t seen;
      if (!record.mask[k]) continue;
      seen = k == 0 ? out_upk.a : k == 1 ? out_upk.b : out_upk.c;
      if (seen !== record.lane[k]) begin
        fail(cycle, $sformatf(
             "vector line %0d lane %0d image %h\n  expected %s\n  seen     %s",
             record.line,
             k,
             record.opnd[k],
             lane_text(
                 record.lane[k]
             ),
             lane_text(
                 seen
             )
             ));
      end else begin
        passed++;
      end
    end
  endtask

  initial begin
    load_vectors();
    if (records.size() == 0) fail(0, "no records loaded");
    for (int cycle = 0; cycle <= last_cycle; cycle++) begin
      drive(cycle);
      // the output register holds its random initial value until the first reset edge
      if (cycle > 0) check(cycle);
      @(posedge clk);
      #1;
    end
    if (next_record != records.size()) fail(last_cycle, "not every record was presented");
    foreach (expected[i]) begin
      fail(last_cycle, $sformatf("vector line %0d never left", records[expected[i]].line));
    end
    $display("tb_unpack: %0d passed, %0d failed", passed, failed);
    if (failed > 0 || passed == 0) $fatal(1, "tb_unpack failed");
    $finish;
  end

endmodule
