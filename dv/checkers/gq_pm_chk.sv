module gq_pm_chk #(
    parameter int ADDR_W    = 9,
    parameter int HDR_W     = 256,
    parameter int RDQ_DEPTH = 4,
    parameter int MISS_W    = 4
) (
    input logic              clk,
    input logic              rst_n,
    input logic              eval_done,
    input logic              trip_event,
    input logic              dma_busy,
    input logic              cfg_unfreeze,
    input logic              frozen,
    input logic              counting,
    input logic              freeze_event,
    input logic [MISS_W-1:0] missed,
    input logic              rec_wr,
    input logic [ADDR_W-1:0] ptr,
    input logic [ADDR_W-1:0] oldest,
    input logic [ HDR_W-1:0] header,
    input logic              rd_req,
    input logic              rd_vld,
    input logic [       2:0] mem_rd,
    input logic [       2:0] mem_init_done
);

  // CAPTURE STATE
  a_frozen_not_counting :
  assert property (@(posedge clk) disable iff (!rst_n) !(frozen && counting));

  a_freeze_event :
  assert property (@(posedge clk) disable iff (!rst_n) freeze_event |-> frozen);

  a_no_record_while_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) eval_done && frozen |=> !rec_wr);

  a_pointer_holds_while_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) frozen && !eval_done |=> $stable(ptr));

  a_drain_keeps_freeze :
  assert property (@(posedge clk) disable iff (!rst_n) frozen && dma_busy |=> frozen);

  a_header_stable :
  assert property (@(posedge clk) disable iff (!rst_n) frozen && $past(
      frozen
  ) |-> $stable(
      header
  ) && $stable(
      oldest
  ));

  a_missed_source :
  assert property (@(posedge clk) disable iff (!rst_n) missed != 0 |-> $past(
      trip_event
  ) && ($past(
      frozen
  ) || $past(
      counting
  ) || $past(
      dma_busy
  )));

  a_unfreeze :
  assert property (
      @(posedge clk) disable iff (!rst_n) frozen && cfg_unfreeze && !dma_busy |=> !frozen);

  // READ PORT
  // Every request gets exactly one response, in order, and the queue
  // never holds more than its depth.
  int in_flight;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight <= 0;
    end else begin
      in_flight <= in_flight + int'(rd_req) - int'(rd_vld);
      a_response_has_request :
      assert (!rd_vld || in_flight > 0)
      else $error("read response without a request");
      a_queue_depth :
      assert (in_flight <= RDQ_DEPTH)
      else $error("%0d reads in flight", in_flight);
      a_one_memory_read :
      assert ($countones(mem_rd) <= 1)
      else $error("drain reads issued to several memories in one cycle");
      a_read_after_init :
      assert (mem_rd == 0 || &mem_init_done)
      else $error("drain read during the init pass");
      a_read_not_on_write :
      assert (mem_rd == 0 || !rec_wr)
      else $error("drain read in a record write cycle");
    end
  end

  c_freeze :
  cover property (@(posedge clk) disable iff (!rst_n) freeze_event);

  c_missed :
  cover property (@(posedge clk) disable iff (!rst_n) missed != 0);

endmodule

bind gq_pm gq_pm_chk #(
    .ADDR_W   (ADDR_W),
    .HDR_W    (HDR_W),
    .RDQ_DEPTH(RDQ_DEPTH),
    .MISS_W   (MISS_W)
) u_pm_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .eval_done    (eval_done),
    .trip_event   (trip_event),
    .dma_busy     (dma_busy),
    .cfg_unfreeze (cfg_unfreeze),
    .frozen       (pm_frozen_q),
    .counting     (pm_count_q),
    .freeze_event (pm_freeze_q),
    .missed       (pm_missed_q),
    .rec_wr       (pm_wr_s1),
    .ptr          (pm_ptr_q),
    .oldest       (pm_oldest_q),
    .header       (pm_header),
    .rd_req       (rd_req),
    .rd_vld       (pm_rd_vld),
    .mem_rd       ({g_word[2].u_mem.op_rd, g_word[1].u_mem.op_rd, g_word[0].u_mem.op_rd}),
    .mem_init_done(pm_mem_init_done)
);
