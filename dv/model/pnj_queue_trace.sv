// One line per cycle with an event, from the first cycle after the sweep: cycle, request accepted,
// maintenance slot taken by the scheduler, MAINT_SHARE, sequence number recirculated at the exit of
// S10 or -1, and a response valid for the first cycle. Written only with +queue_trace=FILE.
module pnj_queue_trace
  import pnj_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic        sweep_done_i,
    input logic        lookup_accept_i,
    input logic        maint_valid_i,
    input logic        maint_ready_i,
    input logic  [7:0] maint_share_i,
    input slot_t       s10_slot_i,
    input slot_t       done_slot_i,
    input logic        rsp_valid_i,
    input logic        rsp_ready_i
);

  int     file = 0;
  longint cycle = 0;
  logic   rsp_held = 1'b0;
  int     share_written = -1;

  initial begin
    string path;
    if ($value$plusargs("queue_trace=%s", path)) begin
      file = $fopen(path, "w");
      if (file == 0) $error("queue trace: cannot open %s", path);
    end
  end

  always @(posedge clk_i) begin
    if (file != 0 && rst_ni && sweep_done_i) begin
      automatic bit maint_push = maint_valid_i && maint_ready_i;
      automatic bit recirc = s10_slot_i.kind != SlotIdle && done_slot_i.kind == SlotIdle;
      automatic bit first_valid = rsp_valid_i && !rsp_held;
      if (lookup_accept_i || maint_push || recirc || first_valid || int'(maint_share_i) != share_written) begin
        $fwrite(file, "%0d %0d %0d %0d %0d %0d\n", cycle, lookup_accept_i, maint_push,
                maint_share_i, recirc ? int'(s10_slot_i.seq) : -1, first_valid);
        share_written = int'(maint_share_i);
      end
      rsp_held <= rsp_valid_i && !rsp_ready_i;
      cycle <= cycle + 1;
    end
  end

  final begin
    if (file != 0) $fclose(file);
  end

endmodule

bind pnj_lpm pnj_queue_trace u_queue_trace (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .sweep_done_i   (sweep_done),
    .lookup_accept_i(lookup_accept),
    .maint_valid_i  (maint_valid),
    .maint_ready_i  (maint_ready),
    .maint_share_i  (maint_share),
    .s10_slot_i     (slot_stage_out[NumStages]),
    .done_slot_i    (slot_done),
    .rsp_valid_i    (rsp_valid_o),
    .rsp_ready_i    (rsp_ready_i)
);
