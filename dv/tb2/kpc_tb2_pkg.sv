// Two-die testbench package

package kpc_tb2_pkg;
  import kpc_pkg::*;

  // Reduced die: 8 cores in 2 domains of 4, 2 partitions
  localparam kpc_cfg_t DieCfg = '{
      NumCores: 8,
      NumDomains: 2,
      CoresPerDomain: 4,
      NumParts: 2,
      NumEvents: 16,
      NumTaps: 63,
      NumSensors: 8,
      BootRatio: 20,
      WindowCycles: 400,
      PeriodWindows: 100,
      BucketWindows: 1000,
      DispatchReset: 15,
      RingDepth: 64
  };

  localparam int unsigned DieCores = DieCfg.NumCores;
  localparam int unsigned DieDomains = DieCfg.NumDomains;
  localparam int unsigned DieParts = DieCfg.NumParts;
  localparam int unsigned DieSensors = DieCfg.NumSensors;

  `include "kpc_regs.svh"
  `include "kpc_scoreboard.svh"
  `include "kpc_axi_master.svh"
  `include "kpc_core_model.svh"
  `include "kpc_pdn_model.svh"
  `include "kpc_vr_model.svh"
  `include "kpc_cg_model.svh"
  `include "kpc_thermal_model.svh"
  `include "kpc_split_ref.svh"
  `include "kpc_die_mirror.svh"
  `include "kpc_die_env.svh"
  `include "kpc_link_model.svh"
  `include "kpc_budget_monitor.svh"
  `include "kpc_xchg_checker.svh"
  `include "kpc_report_checker.svh"
  `include "kpc_counter_log.svh"
  `include "kpc_tb2_env.svh"
  `include "kpc_tb2_test_base.svh"

  // Tests
  `define KPC_TEST(cls) `include `"cls.svh`"
  `define KPC_INCLUDED_TEST(cls)
  `define KPC_TEST_FILE(cls) `include `"cls.svh`"
  `include "kpc_tb2_test_list.svh"
  `undef KPC_TEST
  `undef KPC_INCLUDED_TEST
  `undef KPC_TEST_FILE

  // Map a test name to a new test object
  function automatic kpc_tb2_test_base kpc_create_test(string test_name, kpc_tb2_env env);
    kpc_tb2_test_base t = null;
`define KPC_TEST(cls) if (test_name == `"cls`") begin cls obj = new(env); t = obj; end
`define KPC_INCLUDED_TEST(cls) `KPC_TEST(cls)
`define KPC_TEST_FILE(cls)
    `include "kpc_tb2_test_list.svh"
`undef KPC_TEST
`undef KPC_INCLUDED_TEST
`undef KPC_TEST_FILE
    return t;
  endfunction
endpackage
