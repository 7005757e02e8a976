// Default AXI4 port types: initiator ports carry the master ID, target ports {source tile, master ID}.
`include "tmw_axi_typedef.svh"

package tmw_axi_pkg;
  import tmw_pkg::AddrW;
  import tmw_pkg::IdW;
  import tmw_pkg::SlaveIdW;

  // INITIATOR PORTS
  `TMW_AXI_TYPEDEF(ini64, IdW, AddrW, 64)
  `TMW_AXI_TYPEDEF(ini128, IdW, AddrW, 128)
  `TMW_AXI_TYPEDEF(ini256, IdW, AddrW, 256)

  // TARGET PORTS
  `TMW_AXI_TYPEDEF(tgt64, SlaveIdW, AddrW, 64)
  `TMW_AXI_TYPEDEF(tgt128, SlaveIdW, AddrW, 128)
  `TMW_AXI_TYPEDEF(tgt256, SlaveIdW, AddrW, 256)

endpackage
