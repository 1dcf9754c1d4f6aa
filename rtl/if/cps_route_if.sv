// Routing registers copied from configuration space to every port.
interface cps_route_if;
  import cps_pkg::*;

  cps_bridge_cfg_t                bridge[NUM_PORTS];  // index 0 is the upstream bridge
  logic [NUM_TC-1:0]              tc_vc1;             // TCs mapped to VC1
  logic [NUM_TC-1:0]              tc_en;              // TCs a TLP may carry
  logic [NUM_PORTS-1:0]           vc1_en;
  logic [NUM_PORTS-1:0]           fwd_block;          // contained: forward nothing but configuration
  logic [NUM_PORTS-1:0]           serr_en;            // SERR# Enable of the command register
  logic [NUM_PORTS-1:0]           bridge_serr_en;     // SERR# Enable of the bridge control

  modport cfg(output bridge, output tc_vc1, output tc_en, output vc1_en, output fwd_block, output serr_en,
              output bridge_serr_en);
  modport user(input bridge, input tc_vc1, input tc_en, input vc1_en, input fwd_block, input serr_en,
               input bridge_serr_en);
endinterface
