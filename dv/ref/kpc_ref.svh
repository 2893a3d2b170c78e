// Power-path reference model

`ifndef KPC_REF_SVH
`define KPC_REF_SVH
`include "kpc_ref_alloc.svh"
`include "kpc_ref_pi.svh"
`endif
