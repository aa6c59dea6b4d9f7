package vdf_tb_pkg;
  import vdf_pkg::*;
  import vdf_model_pkg::*;
  import vdf_fault_pkg::*;

  import "DPI-C" function void vdf_tb_error_setup();
  import "DPI-C" function int vdf_tb_error_count();
  import "DPI-C" function void vdf_tb_exit(int code);

  `include "vdf_stimulus.svh"
  `include "vdf_instr.svh"
  `include "vdf_core.svh"
  `include "vdf_tests.svh"
endpackage
