// Conversions between the routing model's types and the RTL's.
package tb_route_conv_pkg;
  import tmw_pkg::*;
  import tmw_ref_route_pkg::*;

  function automatic port_e to_port(ref_port_e port);
    case (port)
      RefN: return PortN;
      RefE: return PortE;
      RefS: return PortS;
      RefW: return PortW;
      default: return PortL;
    endcase
  endfunction

endpackage
