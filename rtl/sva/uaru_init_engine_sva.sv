// Assertions for the init engine.
/* verilator lint_off SYNCASYNCNET */
module uaru_init_engine_sva
  import uaru_pkg::*;
#(
    parameter int unsigned MaxDepth = 1
) (
    input logic      clk,
    input logic      rst_n,
    input init_bus_t fabric_ram_init,
    input logic      fabric_init_done,
    input logic      update_fabric_ready
);

  assert property (@(posedge clk) disable iff (!rst_n)
    fabric_ram_init.active |-> fabric_ram_init.addr < MaintAddrW'(MaxDepth));

  assert property (@(posedge clk) disable iff (!rst_n)
    fabric_init_done |-> !fabric_ram_init.active);

  assert property (@(posedge clk) disable iff (!rst_n)
    !fabric_ram_init.active |=> !fabric_ram_init.active);

  assert property (@(posedge clk) disable iff (!rst_n) fabric_init_done |=> fabric_init_done);

  assert property (@(posedge clk) disable iff (!rst_n)
    fabric_ram_init.active && fabric_ram_init.addr != MaintAddrW'(MaxDepth - 1) |=>
        fabric_ram_init.active && fabric_ram_init.addr == $past(
      fabric_ram_init.addr
  ) + 1'b1);

  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      fabric_init_done
  ) |-> $past(
      update_fabric_ready
  ));

endmodule

bind uaru_init_engine uaru_init_engine_sva #(
    .MaxDepth(MaxDepth)
) u_uaru_init_engine_sva (
    .clk                (clk),
    .rst_n              (rst_n),
    .fabric_ram_init    (fabric_ram_init),
    .fabric_init_done   (fabric_init_done),
    .update_fabric_ready(update_fabric_ready)
);
