// Neighbour model on one router link: encodes, decodes and checks every word.
module tb_link_peer
  import tmw_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  output link_fwd_t fwd_o,
  output link_bwd_t bwd_o,
  output link_mirror_t mirror_o,
  input link_fwd_t fwd_i,
  input link_bwd_t bwd_i,
  input link_mirror_t mirror_i,
  input dr_set_t peer_dr_i,
  input dr_set_t router_dr_i,
  input flit_bus_t tx_i,
  output logic [NumVcs-1:0] tx_credit_o,
  output flit_bus_t rx_o,
  input int unsigned credit_delay_max_i,
  input logic [CtrlCodeW-1:0] ctrl_flip_i,  // bits inverted in the sent control word
  input logic [FlitCodeW-1:0] flit_flip_i,  // bits inverted in the sent flit word
  input logic freeze_i,  // hold the forward bundle after this word
  input logic rx_check_i,  // check the router's words
  output logic credits_full_o,
  output int unsigned errors_o
);

  typedef logic [CreditW-1:0] count_t;

  int unsigned errors = 0;
  int unsigned cycle = 0;
  assign errors_o = errors;

  function automatic void fail(string msg);
    errors++;
    if (errors < 20) $error("%m: %s", msg);
  endfunction

  // TRANSMIT
  link_ctrl_t           tx_word;
  logic [CtrlCodeW-1:0] tx_ctrl_code;
  logic [FlitCodeW-1:0] tx_flit_code;
  link_credit_t         credit_word;
  link_bwd_t            credit_code;
  logic                 tx_hb;
  logic                 credit_valid;
  logic [VcW-1:0]       credit_vc;

  assign tx_word.ctrl = tx_i.ctrl;
  assign tx_word.heartbeat = tx_hb;
  assign credit_word.valid = credit_valid;
  assign credit_word.vc = credit_vc;
  assign credit_word.heartbeat = tx_hb;

  tmw_secded_enc #(
    .DataW(CtrlW)
  ) u_ctrl_enc (
    .data_i(tx_word),
    .code_o(tx_ctrl_code)
  );

  tmw_secded_enc #(
    .DataW(FlitW)
  ) u_flit_enc (
    .data_i(tx_i.flit),
    .code_o(tx_flit_code)
  );

  tmw_secded_enc #(
    .DataW(CreditWordW)
  ) u_credit_enc (
    .data_i(credit_word),
    .code_o(credit_code)
  );

  tmw_secded_enc #(
    .DataW(MirrorW)
  ) u_mirror_enc (
    .data_i(peer_dr_i),
    .code_o(mirror_o)
  );

  // RECEIVE
  link_ctrl_t   rx_word;
  flit_t        rx_flit;
  link_credit_t rx_credit;
  dr_set_t      rx_dr;
  logic         rx_ctrl_bad;
  logic         rx_flit_bad;
  logic         rx_credit_bad;
  logic         rx_mirror_bad;
  logic         unused_corrected;
  logic         unused_flit_corrected;
  logic         unused_credit_corrected;
  logic         unused_mirror_corrected;

  tmw_secded_dec #(
    .DataW(CtrlW)
  ) u_ctrl_dec (
    .code_i         (fwd_i.ctrl),
    .data_o         (rx_word),
    .corrected_o    (unused_corrected),
    .uncorrectable_o(rx_ctrl_bad)
  );

  tmw_secded_dec #(
    .DataW(FlitW)
  ) u_flit_dec (
    .code_i         (fwd_i.flit),
    .data_o         (rx_flit),
    .corrected_o    (unused_flit_corrected),
    .uncorrectable_o(rx_flit_bad)
  );

  tmw_secded_dec #(
    .DataW(CreditWordW)
  ) u_credit_dec (
    .code_i         (bwd_i),
    .data_o         (rx_credit),
    .corrected_o    (unused_credit_corrected),
    .uncorrectable_o(rx_credit_bad)
  );

  tmw_secded_dec #(
    .DataW(MirrorW)
  ) u_mirror_dec (
    .code_i         (mirror_i),
    .data_o         (rx_dr),
    .corrected_o    (unused_mirror_corrected),
    .uncorrectable_o(rx_mirror_bad)
  );

  always_comb begin
    rx_o = '0;
    if (rst_ni && rx_check_i && !rx_ctrl_bad && rx_word.ctrl.valid) begin
      rx_o.ctrl = rx_word.ctrl;
      rx_o.flit = rx_flit;
    end
  end

  // CREDITS TOWARD THE ROUTER
  count_t [NumVcs-1:0] tx_count;
  int unsigned         due_cycle[$];
  logic [VcW-1:0]      due_vc[$];

  always_comb begin
    credits_full_o = 1'b1;
    for (int v = 0; v < NumVcs; v++) begin
      if (tx_count[v] != count_t'(VcDepth)) credits_full_o = 1'b0;
    end
  end

  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      tx_credit_o[v] = (int'(tx_count[v]) - int'(tx_i.ctrl.valid && tx_i.ctrl.vc == VcW'(v)
          && tx_i.ctrl.ftype != FlitConfig)) > 0;
    end
    credit_valid = due_cycle.size() > 0 && due_cycle[0] <= cycle;
    credit_vc = credit_valid ? due_vc[0] : '0;
  end

  // CLOCKED BEHAVIOUR
  logic rx_hb;
  logic credit_hb;
  logic seen_word;
  logic frozen;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_o     <= '0;
      bwd_o     <= '0;
      tx_hb     <= 1'b0;
      tx_count  <= {NumVcs{count_t'(VcDepth)}};
      rx_hb     <= 1'b0;
      credit_hb <= 1'b0;
      seen_word <= 1'b0;
      frozen    <= 1'b0;
      cycle     <= 0;
      due_cycle.delete();
      due_vc.delete();
    end else begin
      cycle <= cycle + 1;
      if (!frozen) begin
        fwd_o.ctrl <= tx_ctrl_code ^ ctrl_flip_i;
        fwd_o.flit <= tx_flit_code ^ flit_flip_i;
      end
      if (freeze_i) frozen <= 1'b1;
      bwd_o <= credit_code;
      tx_hb <= !tx_hb;

      // Words from the router are good and toggle in every cycle
      if (rx_check_i) begin
        if (rx_ctrl_bad) fail("control word from the router is uncorrectable");
        if (rx_credit_bad) fail("credit word from the router is uncorrectable");
        if (seen_word && rx_word.heartbeat == rx_hb) fail("control heartbeat did not toggle");
        if (seen_word && rx_credit.heartbeat == credit_hb) fail("credit heartbeat did not toggle");
        if (seen_word && (rx_mirror_bad || rx_dr != router_dr_i)) fail("mirror mismatch");
        if (rx_word.ctrl.valid && rx_flit_bad) fail("flit from the router is uncorrectable");
      end
      rx_hb <= rx_word.heartbeat;
      credit_hb <= rx_credit.heartbeat;
      seen_word <= 1'b1;

      // Credit accounting toward the router
      for (int v = 0; v < NumVcs; v++) begin
        int next;
        next = int'(tx_count[v]);
        if (tx_i.ctrl.valid && tx_i.ctrl.ftype != FlitConfig && tx_i.ctrl.vc == VcW'(v)) begin
          next--;
        end
        if (rx_check_i && !rx_credit_bad && rx_credit.valid && rx_credit.vc == VcW'(v)) next++;
        if (next < 0) fail($sformatf("sent on VC %0d without a credit", v));
        if (next > int'(VcDepth)) fail($sformatf("credit beyond the depth on VC %0d", v));
        tx_count[v] <= count_t'(next);
      end

      // A received data flit frees its slot after a random delay
      if (credit_valid) begin
        void'(due_cycle.pop_front());
        void'(due_vc.pop_front());
      end
      if (rx_o.ctrl.valid && rx_o.ctrl.ftype != FlitConfig) begin
        int unsigned at;
        at = cycle + 1 + $urandom_range(credit_delay_max_i);
        if (due_cycle.size() > 0 && at < due_cycle[$]) at = due_cycle[$];
        due_cycle.push_back(at);
        due_vc.push_back(rx_o.ctrl.vc);
      end
    end
  end

endmodule
