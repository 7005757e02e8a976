// Channel and bundle types of one AXI4 port flavour.
`ifndef TMW_AXI_TYPEDEF_SVH
`define TMW_AXI_TYPEDEF_SVH

`define TMW_AXI_TYPEDEF(prefix, id_w, addr_w, data_w) \
  typedef struct packed { \
    logic [id_w-1:0]   id; \
    logic [addr_w-1:0] addr; \
    logic [7:0]        len; \
    logic [2:0]        size; \
    logic [1:0]        burst; \
    logic              lock; \
    logic [3:0]        cache; \
    logic [2:0]        prot; \
    logic [3:0]        qos; \
    logic              user; \
  } prefix``_ax_t; \
  typedef struct packed { \
    logic [data_w-1:0]   data; \
    logic [data_w/8-1:0] strb; \
    logic                last; \
  } prefix``_w_t; \
  typedef struct packed { \
    logic [id_w-1:0] id; \
    logic [1:0]      resp; \
  } prefix``_b_t; \
  typedef struct packed { \
    logic [id_w-1:0]   id; \
    logic [data_w-1:0] data; \
    logic [1:0]        resp; \
    logic              last; \
  } prefix``_r_t; \
  typedef struct packed { \
    prefix``_ax_t aw; \
    logic         aw_valid; \
    prefix``_w_t  w; \
    logic         w_valid; \
    logic         b_ready; \
    prefix``_ax_t ar; \
    logic         ar_valid; \
    logic         r_ready; \
  } prefix``_req_t; \
  typedef struct packed { \
    logic         aw_ready; \
    logic         w_ready; \
    prefix``_b_t  b; \
    logic         b_valid; \
    logic         ar_ready; \
    prefix``_r_t  r; \
    logic         r_valid; \
  } prefix``_rsp_t;

`endif
