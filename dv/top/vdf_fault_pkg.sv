package vdf_fault_pkg;
  import vdf_pkg::*;

  typedef enum int {
    DIGIT,
    RESIDUE,
    ALIGNMENT,
    SELECTION,
    CONTROL
  } fault_group_e;

  localparam int NUM_GROUPS = 5;
  localparam int VALUE_W = 512;

  typedef logic [VALUE_W-1:0] fault_value_t;

  typedef struct {
    string        name;
    int           width;
    int           declared_width;
    fault_group_e group;
  } fault_row_t;

  typedef struct {
    int           row;
    int           bit_index;
    tag_t         tag;
    bit           flipped;
    fault_value_t old_value;
    fault_value_t new_value;
  } fault_flip_t;

  // the engine samples and flips only for the tests that turn it on
  bit           enabled;

  // register table, filled by the engine at time 0
  fault_row_t   rows         [$];

  // which rows hold an operation, sampled after each clock edge
  bit           row_valid    [$];
  tag_t         row_tag      [$];

  // flips to make before the next edge, and the flips made
  fault_flip_t  requests     [$];
  fault_flip_t  flips        [$];

  // one register traced by value for the engine self-test
  int           watch_row = -1;
  fault_value_t watch_trace  [$];

  function automatic string group_name(fault_group_e group);
    case (group)
      DIGIT: return "digit";
      RESIDUE: return "residue";
      ALIGNMENT: return "alignment";
      SELECTION: return "selection";
      default: return "control";
    endcase
  endfunction

  function automatic int find_row(string name);
    foreach (rows[r]) if (rows[r].name == name) return r;
    return -1;
  endfunction

  function automatic void request(int row, int bit_index, tag_t tag);
    fault_flip_t flip;
    flip.row = row;
    flip.bit_index = bit_index;
    flip.tag = tag;
    requests.push_back(flip);
  endfunction

endpackage
