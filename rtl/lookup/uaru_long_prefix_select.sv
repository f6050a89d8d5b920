// Longest matching long-prefix entry, two levels of the select tree per stage.
module uaru_long_prefix_select
  import uaru_pkg::*;
  import uaru_trie_pkg::*;
#(
    localparam int unsigned Entries = LongPrefixEntries,
    localparam int unsigned LengthW = 7,
    localparam int unsigned Levels  = $clog2(Entries),
    localparam int unsigned Stages  = (Levels + 1) / 2
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       array_select_valid_s0,
    input  logic         [Entries-1:0] array_select_match_s0,
    input  logic         [LengthW-1:0] array_select_length_s0[Entries],
    input  route_res_t                 array_select_result_s0[Entries],
    input  logic                       array_select_error_s0,            // an uncorrectable entry
    output logic                       select_lp_valid_out,              // Stages clocks later
    output table_match_t               select_lp_match_out
);

  if ((1 << Levels) != Entries || Levels < 1) begin : gen_bad_size
    $error("long-prefix entries must be a power of two");
  end

  typedef struct packed {
    logic               hit;
    logic [LengthW-1:0] length;
    route_res_t         result;
  } candidate_t;

  // Level l has Entries >> l nodes. Levels 2, 4, ... and the last are registered.
  candidate_t leaf [ Entries];
  logic       valid[Stages+1];
  logic       error[Stages+1];

  assign valid[0] = array_select_valid_s0;
  assign error[0] = array_select_error_s0;

  for (genvar i = 0; i < Entries; i++) begin : g_leaf
    assign leaf[i] = '{
            array_select_match_s0[i],
            array_select_length_s0[i],
            array_select_result_s0[i]
        };
  end

  for (genvar level = 1; level <= Levels; level++) begin : g_level
    localparam int unsigned Width = Entries >> level;
    localparam bit Registered = (level % 2 == 0) || (level == Levels);
    localparam int unsigned StageIn = (level - 1) / 2;  // valid of the level's inputs

    candidate_t in_node [2*Width];
    candidate_t out_node[  Width];

    if (level == 1) begin : g_from_leaf
      assign in_node = leaf;
    end else begin : g_from_level
      assign in_node = g_level[level-1].out_node;
    end

    // The lower index wins a tie
    for (genvar i = 0; i < Width; i++) begin : g_node
      candidate_t low;
      candidate_t high;
      candidate_t pick;

      assign low  = in_node[2*i];
      assign high = in_node[2*i+1];
      assign pick = (high.hit && (!low.hit || (high.length > low.length))) ? high : low;

      if (Registered) begin : g_reg
        always_ff @(posedge clk) begin
          if (valid[StageIn]) out_node[i] <= pick;
        end
      end else begin : g_wire
        assign out_node[i] = pick;
      end
    end
  end

  for (genvar stage = 1; stage <= Stages; stage++) begin : g_valid
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) valid[stage] <= 1'b0;
      else if (valid[stage-1] || valid[stage]) valid[stage] <= valid[stage-1];
    end

    always_ff @(posedge clk) begin
      if (valid[stage-1]) error[stage] <= error[stage-1];
    end
  end

  candidate_t best;

  assign best = g_level[Levels].out_node[0];

  always_comb begin
    select_lp_valid_out        = valid[Stages];
    select_lp_match_out        = '0;
    select_lp_match_out.error  = error[Stages];
    select_lp_match_out.hit    = best.hit;
    select_lp_match_out.length = best.hit ? PrefixLenW'(best.length) : '0;
    select_lp_match_out.result = best.hit ? best.result : '0;
  end

endmodule
