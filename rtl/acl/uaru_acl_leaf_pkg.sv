// Types shared by the ACL leaf matcher's compare and select stages.
package uaru_acl_leaf_pkg;

  import uaru_pkg::*;

  localparam int unsigned HalvesPerLane = 2;
  localparam int unsigned LeafCandidates = AclLanes * HalvesPerLane;  // candidate c is IPv4 slot c
  localparam int unsigned GroupW = 8;  // prefix reduce group in the first compare stage
  localparam int unsigned Ipv6Groups = AddrW / GroupW;
  localparam int unsigned Ipv4Groups = Ipv4W / GroupW;

  // One rule slot after the compare. Candidate 2l is lane l's IPv6 rule or its
  // first IPv4 rule, so position order is slot order in both families.
  typedef struct packed {
    logic                 match;
    logic [PriorityW-1:0] rank;
    logic [RuleIdW-1:0]   rule_id;
    acl_action_t          action;
  } acl_candidate_t;

  // Lower rank wins, then lower rule id. On a full tie the left (lower slot)
  // input wins.
  function automatic acl_candidate_t acl_pick(input acl_candidate_t left,
                                              input acl_candidate_t right);
    logic left_first;
    left_first = {left.rank, left.rule_id} <= {right.rank, right.rule_id};
    if (left.match && (!right.match || left_first)) return left;
    return right;
  endfunction

endpackage
