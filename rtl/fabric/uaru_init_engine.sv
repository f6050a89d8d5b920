// Clears every table word after reset by writing all-zero codewords.
module uaru_init_engine
  import uaru_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  logic             update_fabric_ready,
    output init_bus_t        fabric_ram_init,
    output logic             fabric_init_done,
    output logic      [31:0] fabric_csr_init_progress  // words cleared in the deepest memory
);

  function automatic int unsigned deepest_memory();
    int unsigned depth;
    depth = 1;
    for (int unsigned id = 0; id < 2 ** MemIdW; id++) begin
      if (mem_depth(mem_id_e'(id)) > depth) depth = mem_depth(mem_id_e'(id));
    end
    return depth;
  endfunction

  localparam int unsigned MaxDepth = deepest_memory();
  localparam logic [MaintAddrW-1:0] LastAddr = MaintAddrW'(MaxDepth - 1);

  // ADDRESS WALK
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fabric_ram_init.active <= 1'b1;
      fabric_ram_init.addr   <= '0;
    end else if (fabric_ram_init.active) begin
      fabric_ram_init.active <= (fabric_ram_init.addr != LastAddr);
      fabric_ram_init.addr   <= fabric_ram_init.addr + 1'b1;
    end
  end

  // PROGRESS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fabric_csr_init_progress <= '0;
    end else if (fabric_ram_init.active) begin
      fabric_csr_init_progress <= fabric_csr_init_progress + 1'b1;
    end
  end

  // DONE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fabric_init_done <= 1'b0;
    end else if (!fabric_ram_init.active && update_fabric_ready) begin
      fabric_init_done <= 1'b1;
    end
  end

endmodule
