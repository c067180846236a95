// Top-level testbench models

package bnc_tb_pkg;
  import bnc_pkg::*;

  `include "bnc_tb_util.svh"
  `include "bnc_tb_ref.svh"
  `include "bnc_tb_socket.svh"
  `include "bnc_tb_link.svh"
  `include "bnc_tb_switch.svh"
  `include "bnc_tb_standin.svh"
  `include "bnc_tb_fnode.svh"
  `include "bnc_tb_legs.svh"
endpackage
