// Build options of the top-level testbench

`ifndef KSC_TB_CONFIG_SVH
`define KSC_TB_CONFIG_SVH

// Sub-cores of the core under test, 1 or 2, set with +define+KSC_SUBCORES=<n>
`ifndef KSC_SUBCORES
`define KSC_SUBCORES 2
`endif

`endif
