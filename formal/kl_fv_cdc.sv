// Command crossing proof

module kl_fv_cdc
  import kl_pkg::*;
  import kl_regs_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      tck_i,
    input logic                      trst_ni,
    input logic                      tdi_i,
    input logic                      tap_capture_dr_i,
    input logic                      tap_shift_dr_i,
    input logic                      tap_update_dr_i,
    input logic                      tap_sel_access_i,
    input logic                      tap_sel_seed_i,
    input logic                      tap_done_i,
    input logic                      tap_error_i,
    input logic [  ApbDataWidth-1:0] tap_rdata_i,
    input logic                      seed_push_ack_i,
    input logic                      seed_push_drop_i,
    input logic [FifoLevelWidth-1:0] fifo_level_i,
    input logic [ TapCountWidth-1:0] cmd_count_i,
    input logic [SeedCountWidth-1:0] seed_count_i
);

  logic core_init_q = 1'b1;
  logic tck_init_q = 1'b1;
  logic core_rst_n;
  logic tck_rst_n;

  logic cmd_req;
  kl_tap_cmd_t cmd;
  logic cmd_ack;
  kl_cmd_rsp_t cmd_rsp;
  logic seed_req;
  logic [PrpgWidth-1:0] seed;
  logic seed_ack;
  kl_seed_rsp_t seed_rsp;
  logic mirror_req;
  kl_mirror_t mirror;
  logic mirror_ack;
  logic mirror_drop;
  logic core_notice;
  logic core_echo;
  logic tck_notice;
  logic tck_echo;
  logic tap_req;
  logic seed_push;

  // Core side of the tracking
  logic tap_req_q = 1'b0;
  logic seed_push_q = 1'b0;
  logic cmd_take;
  logic seed_take;
  logic [2:0] cmd_mark_q = 3'd0;
  logic cmd_taken_q = 1'b0;
  logic [2:0] seed_mark_q = 3'd0;
  logic seed_taken_q = 1'b0;
  kl_tap_cmd_t cmd_held_q;
  logic [PrpgWidth-1:0] seed_held_q;

  // TCK side of the tracking
  logic [1:0] tck_edges_q = 2'd0;
  logic [1:0] tck_edges_seen_q = 2'd0;
  logic [1:0] tck_edges_seen_late_q = 2'd0;
  logic [2:0] cmd_loaded_q = 3'd0;
  logic cmd_snap_q = 1'b0;
  logic [2:0] seed_loaded_q = 3'd0;
  logic seed_snap_q = 1'b0;
  logic cmd_req_q = 1'b0;
  logic seed_req_q = 1'b0;
  kl_tap_cmd_t cmd_last_q;
  logic [PrpgWidth-1:0] seed_last_q;

  // Start both domains in reset
  always_ff @(posedge clk_i) core_init_q <= 1'b0;
  always_ff @(posedge tck_i) tck_init_q <= 1'b0;

  // Keep two core edges between TCK edges
  // The block runs clk_i at 425 MHz and TCK at 50 MHz. With free clocks the
  // solver can stall clk_i for several TCK cycles, which lets the TCK side
  // read a stale echo and a stale status copy as answers to its own reset.
  always_ff @(posedge tck_i) tck_edges_q <= tck_edges_q + 2'd1;

  always_ff @(posedge clk_i) begin
    tck_edges_seen_q      <= tck_edges_q;
    tck_edges_seen_late_q <= tck_edges_seen_q;
  end

  // Follow the TAP controller and the arbiter and FIFO answers
  always_comb begin
    if (core_init_q) assume (!rst_ni);
    if (tck_init_q) assume (!trst_ni);
    assume (2'(tck_edges_q - tck_edges_seen_late_q) <= 2'd1);
    assume (!(tap_sel_access_i && tap_sel_seed_i));
    assume (32'(tap_capture_dr_i) + 32'(tap_shift_dr_i) + 32'(tap_update_dr_i) <= 1);
    if (tap_done_i) assume (tap_req && core_rst_n);
    if (seed_push_ack_i) assume (seed_push && core_rst_n);
    if (seed_push_drop_i) assume (seed_push_ack_i);
  end

  kl_rst_sync u_core_rst_sync (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .test_en_i(1'b0),
      .rst_no(core_rst_n)
  );

  kl_rst_sync u_tck_rst_sync (
      .clk_i(tck_i),
      .rst_ni(trst_ni),
      .test_en_i(1'b0),
      .rst_no(tck_rst_n)
  );

  kl_cmd_cdc u_cmd_cdc (
      .clk_i            (clk_i),
      .rst_ni           (core_rst_n),
      .test_en_i        (1'b0),
      .cmd_req_i        (cmd_req),
      .cmd_i            (cmd),
      .cmd_ack_o        (cmd_ack),
      .cmd_rsp_o        (cmd_rsp),
      .seed_req_i       (seed_req),
      .seed_i           (seed),
      .seed_ack_o       (seed_ack),
      .seed_rsp_o       (seed_rsp),
      .mirror_req_o     (mirror_req),
      .mirror_o         (mirror),
      .mirror_ack_i     (mirror_ack),
      .mirror_drop_i    (mirror_drop),
      .core_notice_o    (core_notice),
      .core_echo_i      (core_echo),
      .tck_notice_i     (tck_notice),
      .tck_echo_o       (tck_echo),
      .tap_req_o        (tap_req),
      .tap_done_i       (tap_done_i),
      .tap_error_i      (tap_error_i),
      .tap_rdata_i      (tap_rdata_i),
      .seed_push_o      (seed_push),
      .seed_push_ack_i  (seed_push_ack_i),
      .seed_push_drop_i (seed_push_drop_i),
      .fifo_level_i     (fifo_level_i),
      .cmd_count_i      (cmd_count_i),
      .seed_count_i     (seed_count_i),
      .tap_seed_accept_o(),
      .tap_seed_drop_o  (),
      .tap_overrun_o    ()
  );

  kl_tdr u_tdr (
      .tck_i           (tck_i),
      .trst_ni         (tck_rst_n),
      .test_en_i       (1'b0),
      .tdi_i           (tdi_i),
      .tdo_o           (),
      .tap_capture_dr_i(tap_capture_dr_i),
      .tap_shift_dr_i  (tap_shift_dr_i),
      .tap_update_dr_i (tap_update_dr_i),
      .tap_sel_access_i(tap_sel_access_i),
      .tap_sel_seed_i  (tap_sel_seed_i),
      .cmd_req_o       (cmd_req),
      .cmd_o           (cmd),
      .cmd_ack_i       (cmd_ack),
      .cmd_rsp_i       (cmd_rsp),
      .seed_req_o      (seed_req),
      .seed_o          (seed),
      .seed_ack_i      (seed_ack),
      .seed_rsp_i      (seed_rsp),
      .mirror_req_i    (mirror_req),
      .mirror_i        (mirror),
      .mirror_ack_o    (mirror_ack),
      .mirror_drop_o   (mirror_drop),
      .core_notice_i   (core_notice),
      .core_echo_o     (core_echo),
      .tck_notice_o    (tck_notice),
      .tck_echo_i      (tck_echo)
  );

  // Take a command on the first cycle of its access and a seed on its FIFO answer
  assign cmd_take  = core_rst_n && tap_req && !tap_req_q;
  assign seed_take = core_rst_n && seed_push && seed_push_ack_i;

  // Count what the core has taken
  // A core reset marks every command and seed sent so far as taken, because
  // the core must never start one of them afterwards. The marks count rather
  // than toggle, because a TCK reset can withdraw a command that the core
  // never sees, and the core can register a take after the next Update-DR.
  always_ff @(posedge clk_i) begin
    tap_req_q   <= core_rst_n && tap_req;
    seed_push_q <= core_rst_n && seed_push;
    if (!core_rst_n) begin
      cmd_mark_q  <= cmd_loaded_q;
      seed_mark_q <= seed_loaded_q;
    end else begin
      if (cmd_take) cmd_mark_q <= cmd_mark_q + 1'b1;
      if (seed_take) seed_mark_q <= seed_mark_q + 1'b1;
    end
    if (cmd_take) cmd_taken_q <= !cmd_taken_q;
    if (seed_take) seed_taken_q <= !seed_taken_q;
    if (cmd_take) cmd_held_q <= cmd;
    if (seed_push && !seed_push_q) seed_held_q <= seed;
  end

  // Count what the TAP side has sent
  always_ff @(posedge tck_i) begin
    if (tck_rst_n && u_tdr.cmd_load) begin
      cmd_loaded_q <= cmd_loaded_q + 1'b1;
      cmd_snap_q   <= cmd_taken_q;
    end
    if (tck_rst_n && u_tdr.seed_load) begin
      seed_loaded_q <= seed_loaded_q + 1'b1;
      seed_snap_q   <= seed_taken_q;
    end
    cmd_req_q   <= tck_rst_n && cmd_req;
    seed_req_q  <= tck_rst_n && seed_req;
    cmd_last_q  <= cmd;
    seed_last_q <= seed;
  end

  // Never take a command or seed twice, or one sent before a core reset
  CmdNoReplay_A :
  assert property (@(posedge clk_i) !cmd_take || cmd_loaded_q != cmd_mark_q);

  SeedNoReplay_A :
  assert property (@(posedge clk_i) !seed_take || seed_loaded_q != seed_mark_q);

  // Answer a command or seed only after the core has taken it
  CmdTakenBeforeAnswer_A :
  assert property (@(posedge tck_i) !(tck_rst_n && u_tdr.cmd_answer) || cmd_taken_q != cmd_snap_q);

  SeedTakenBeforeAnswer_A :
  assert property (@(posedge tck_i)
      !(tck_rst_n && u_tdr.seed_answer) || seed_taken_q != seed_snap_q);

  // Hold the bundled data while either side works on it
  CmdStableInCore_A :
  assert property (@(posedge clk_i) !(core_rst_n && tap_req && tap_req_q) || cmd == cmd_held_q);

  SeedStableInCore_A :
  assert property (@(posedge clk_i) !(core_rst_n && seed_push && seed_push_q) || seed == seed_held_q);

  CmdStableInTck_A :
  assert property (@(posedge tck_i) !(tck_rst_n && cmd_req && cmd_req_q) || cmd == cmd_last_q);

  SeedStableInTck_A :
  assert property (@(posedge tck_i) !(tck_rst_n && seed_req && seed_req_q) || seed == seed_last_q);

endmodule
