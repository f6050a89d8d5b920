// Assertions for the long-prefix compare array's maintenance port.
/* verilator lint_off SYNCASYNCNET */
module uaru_long_prefix_array_sva
  import uaru_pkg::*;
(
    // A checker watches only some fields of the records it is given
    /* verilator lint_off UNUSEDSIGNAL */
    input logic        clk,
    input logic        rst_n,
    input slot_t       slot_s6,
    input logic        lookup_array_valid_s6,
    input logic        maint_hit_s6,
    input logic        maint_read_s6,
    input logic        maint_write_s6,
    input maint_done_t array_fabric_done,
    input maint_rsp_t  array_fabric_rsp
    /* verilator lint_on UNUSEDSIGNAL */
);

  // An access only in a bubble, never twice for one head
  assert property (@(posedge clk) disable iff (!rst_n)
    maint_hit_s6 |-> slot_s6.valid && !slot_s6.key && !lookup_array_valid_s6);

  assert property (@(posedge clk) disable iff (!rst_n) array_fabric_done.valid |-> !maint_hit_s6);

  assert property (@(posedge clk) disable iff (!rst_n)
    maint_hit_s6 |=> array_fabric_done.valid && array_fabric_done.seq == $past(
      slot_s6.seq
  ));

  assert property (@(posedge clk) disable iff (!rst_n) maint_write_s6 |-> maint_hit_s6);

  // A read answers two cycles later, and nothing else does
  assert property (@(posedge clk) disable iff (!rst_n) array_fabric_rsp.valid == $past(
      maint_read_s6, 2
  ));

endmodule

bind uaru_long_prefix_array uaru_long_prefix_array_sva u_uaru_long_prefix_array_sva (
    .clk                  (clk),
    .rst_n                (rst_n),
    .slot_s6              (slot_s6),
    .lookup_array_valid_s6(lookup_array_valid_s6),
    .maint_hit_s6         (maint_hit_s6),
    .maint_read_s6        (maint_read_s6),
    .maint_write_s6       (maint_write_s6),
    .array_fabric_done    (array_fabric_done),
    .array_fabric_rsp     (array_fabric_rsp)
);
