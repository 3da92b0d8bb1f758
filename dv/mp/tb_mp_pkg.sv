package tb_mp_pkg;
  import blsu_pkg::*;
  import tb_pkg::*;

  localparam int unsigned Lsus = 2;

  import "DPI-C" function int blsu_rvwmo_write_log(input string path);

  `include "tb_directory.svh"
  `include "tb_litmus.svh"

endpackage
