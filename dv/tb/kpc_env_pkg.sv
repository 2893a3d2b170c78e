// Testbench environment package

package kpc_env_pkg;
  import kpc_pkg::*;

  `include "kpc_regs.svh"
  `include "kpc_scoreboard.svh"
  `include "kpc_axi_master.svh"
  `include "kpc_core_model.svh"
  `include "kpc_pdn_model.svh"
  `include "kpc_vr_model.svh"
  `include "kpc_cg_model.svh"
  `include "kpc_thermal_model.svh"
  `include "kpc_reg_table.svh"
  `include "kpc_vf_monitor.svh"
  `include "kpc_snap.svh"
  `include "kpc_reg_ref.svh"
  `include "kpc_droop_model.svh"
  `include "kpc_cover.svh"
  `include "kpc_env.svh"
  `include "kpc_test_base.svh"

  // Tests
  `define KPC_TEST(cls) `include `"cls.svh`"
  `define KPC_INCLUDED_TEST(cls)
  `define KPC_TEST_FILE(cls) `include `"cls.svh`"
  `include "kpc_test_list.svh"
  `undef KPC_TEST
  `undef KPC_INCLUDED_TEST
  `undef KPC_TEST_FILE

  // Map a test name to a new test object
  function automatic kpc_test_base kpc_create_test(string test_name, kpc_env env);
    kpc_test_base t = null;
`define KPC_TEST(cls) if (test_name == `"cls`") begin cls obj = new(env); t = obj; end
`define KPC_INCLUDED_TEST(cls) `KPC_TEST(cls)
`define KPC_TEST_FILE(cls)
    `include "kpc_test_list.svh"
`undef KPC_TEST
`undef KPC_INCLUDED_TEST
`undef KPC_TEST_FILE
    return t;
  endfunction
endpackage
