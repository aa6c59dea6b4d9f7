typedef enum int {
  LANE_OP,
  LANE_LOAD,
  LANE_STORE
} lane_e;

class vdf_instr;

  // program fields
  lane_e                lane;
  logic   [  OPC_W-1:0] opcode;
  logic   [  FMT_W-1:0] format;
  logic   [  RND_W-1:0] rounding;
  reg_t                 src              [NUM_SRC];
  reg_t                 dst;
  int_t                 int_operand;
  logic                 wide;
  reg_t                 mem_reg;
  data_t                image;
  logic   [       63:0] upper_junk;
  int                   latency;
  int                   commit_delay;

  // set at dispatch
  tag_t                 tag;
  longint               seq;
  longint               mem_index;
  longint               cb_index;

  // expected outcome
  bit                   doomed;
  int_t                 status_in;
  data_t                operand          [NUM_SRC];
  bit                   operands_known;
  bit                   illegal;
  data_t                result;
  int_t                 int_result;
  flags_t               flags;
  bit                   trap;
  logic   [CAUSE_W-1:0] cause;
  bit                   writes_reg;
  bit                   new_status_valid;
  int_t                 new_status;
  data_t                store_data;
  bit                   sources_open;
  bit                   result_open;

  // progress
  bit                   accepted;
  longint               accept_cycle;
  bit                   reported;
  longint               report_cycle;
  bit                   seen_trap;
  logic   [CAUSE_W-1:0] seen_cause;
  int_t                 seen_int;
  bit                   check_queued;
  bit                   data_sent;
  longint               data_cycle;
  bit                   early_data_sent;
  longint               early_data_cycle;
  longint               data_due;
  bit                   committed;
  longint               commit_cycle;
  bit                   missing_reported;

  // injected fault
  bit                   fault;
  fault_group_e         fault_group;
  string                fault_register;
  int                   fault_bit;
  longint               fault_cycle;
  bit                   fault_caught;
  int                   fault_outcome;
  string                fault_expected;
  string                fault_seen;
  bit                   fault_retry;
  longint               fault_sighted;
  int                   fault_wait;
  bit                   fault_random;

  function new();
    latency = -1;
    commit_delay = -1;
    fault_sighted = -1;
    operands_known = 1'b1;
  endfunction

  function vdf_instr replay();
    vdf_instr copy = new();
    copy.lane = lane;
    copy.opcode = opcode;
    copy.format = format;
    copy.rounding = rounding;
    copy.src = src;
    copy.dst = dst;
    copy.int_operand = int_operand;
    copy.wide = wide;
    copy.mem_reg = mem_reg;
    copy.image = image;
    copy.upper_junk = upper_junk;
    copy.latency = latency;
    return copy;
  endfunction

  function bit on_op_lane();
    return lane == LANE_OP;
  endfunction

  function bit complete();
    return lane == LANE_STORE ? accepted : reported;
  endfunction

  function longint complete_cycle();
    return lane == LANE_STORE ? accept_cycle : report_cycle;
  endfunction

  // register image written by a load
  function data_t load_value();
    return wide ? image : {64'd0, image[63:0]};
  endfunction

  static function string format_name(logic [FMT_W-1:0] fmt);
    case (fmt)
      FMT_D64_DPD: return "d64dpd";
      FMT_D64_BID: return "d64bid";
      FMT_D128_DPD: return "d128dpd";
      FMT_D128_BID: return "d128bid";
      default: return $sformatf("fmt%0d", fmt);
    endcase
  endfunction

  static function string op_name(logic [OPC_W-1:0] opc);
    opcode_e op = opcode_e'(opc);
    if (!op_legal(opc)) return $sformatf("op%02h", opc);
    return op.name();
  endfunction

  function string describe();
    string text;
    case (lane)
      LANE_LOAD:
      return $sformatf(
          "tag %0d load%0s r%0d image %032h", tag, wide ? "128" : "64", mem_reg, image
      );
      LANE_STORE: return $sformatf("tag %0d store%0s r%0d", tag, wide ? "128" : "64", mem_reg);
      default: begin
        logic [NUM_SRC-1:0] used = op_sources(opcode_e'(opcode));
        text = $sformatf(
            "tag %0d %0s %0s rnd %0d dst r%0d",
            tag,
            op_name(
                opcode
            ),
            format_name(
                format
            ),
            rounding,
            dst
        );
        for (int s = 0; s < NUM_SRC; s++)
        if (used[s])
          text = {
            text,
            $sformatf(" %0s=r%0d:%032h", s == 0 ? "a" : s == 1 ? "b" : "c", src[s], operand[s])
          };
        return {text, $sformatf(" int %016h status %016h", int_operand, status_in)};
      end
    endcase
  endfunction

  function string expected_text();
    return $sformatf(
        "trap %0d cause %0d int %016h flags %02h writes %0d result %032h",
        trap,
        cause,
        int_result,
        flags,
        writes_reg,
        result
    );
  endfunction

endclass

// registers and status register, committed or speculative
class vdf_state;

  data_t regs[NUM_REGS];
  bit    known[NUM_REGS];
  // resting on an elementary result not yet seen
  bit    open[NUM_REGS];
  int_t  status;
  bit    status_open;
  bit    behind_trap;

  function new();
    reset();
  endfunction

  function void reset();
    foreach (known[r]) known[r] = 1'b0;
    foreach (open[r]) open[r] = 1'b0;
    status = SR_RESET;
    status_open = 1'b0;
    behind_trap = 1'b0;
  endfunction

  function void copy_from(vdf_state other);
    regs = other.regs;
    known = other.known;
    open = other.open;
    status = other.status;
    status_open = other.status_open;
    behind_trap = 1'b0;
  endfunction

  // the effect of one instruction at its commit, in program order
  function void apply(vdf_instr ins);
    case (ins.lane)
      LANE_LOAD: begin
        regs[ins.mem_reg]  = ins.load_value();
        known[ins.mem_reg] = 1'b1;
        open[ins.mem_reg]  = 1'b0;
      end
      LANE_OP: begin
        bit unsure = ins.sources_open || ins.result_open;
        if (ins.trap) begin
          behind_trap = 1'b1;
          status[SR_CAUSE_LSB+:CAUSE_W] = ins.cause;
          status[SR_TAG_LSB+:TAG_W] = ins.tag;
        end else begin
          if (ins.writes_reg) begin
            regs[ins.dst]  = ins.result;
            known[ins.dst] = ins.operands_known;
          end
          if (ins.new_status_valid) status = ins.new_status;
          else status[SR_FLAGS_LSB+:FLAG_W] |= ins.flags;
        end

        // an outcome still open leaves its destination and flags open, whether it writes or not
        if (ins.writes_reg && !ins.trap) open[ins.dst] = unsure;
        else if (unsure) open[ins.dst] = 1'b1;
        if (ins.new_status_valid && !ins.trap) status_open = 1'b0;
        else if (unsure) status_open = 1'b1;
      end
      default: ;
    endcase
  endfunction

endclass
