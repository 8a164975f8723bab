// ============================================================================
// sau_age_arb.sv
// Lock-bank arbiter by age, then requester
// ============================================================================
module sau_age_arb #(
  parameter int unsigned NumReq    = 20,
  parameter int unsigned AgeBits   = 10,
  parameter type         payload_t = logic,

  localparam int unsigned IdW = (NumReq > 1) ? $clog2(NumReq) : 1
) (
  input  logic                                clk_i,
  input  logic                                rst_ni,
  input  logic                                busy_i,
  input  logic     [ NumReq-1:0]              head_valid_i,
  input  logic     [ NumReq-1:0][AgeBits-1:0] head_age_i,
  input  payload_t [ NumReq-1:0]              head_data_i,
  input  logic     [ NumReq-1:0]              compl_valid_i,
  input  logic     [ NumReq-1:0][AgeBits-1:0] compl_age_i,
  input  payload_t [ NumReq-1:0]              compl_data_i,
  input  logic                                cmd_valid_i,
  input  logic     [AgeBits-1:0]              cmd_age_i,
  input  payload_t                            cmd_data_i,
  output logic     [ NumReq-1:0]              head_grant_o,
  output logic     [ NumReq-1:0]              compl_grant_o,
  output logic                                cmd_grant_o,
  output logic                                win_valid_o,
  output logic     [    IdW-1:0]              win_req_o,
  output logic                                win_compl_o,
  output payload_t                            win_data_o
);

  // ==========================================================================
  // Parameters
  // ==========================================================================
  // The supervisor counts as requester NumReq
  localparam int unsigned ReqW = $clog2(NumReq + 1);
  localparam int unsigned PayloadW = $bits(payload_t);
  localparam int unsigned KeyW = 1 + AgeBits + ReqW + 1;
  localparam int unsigned NodeW = KeyW + PayloadW;
  localparam int unsigned NumCand = 2 * NumReq + 1;
  localparam int unsigned Levels = $clog2(NumCand);
  localparam int unsigned Leaves = 1 << Levels;
  localparam int unsigned CmdLeaf = 2 * NumReq;

  // ==========================================================================
  // Candidate keys
  // ==========================================================================
  // A key is {valid, age, inverted requester, completion}. Every valid key is
  // unique, so the largest one names the winner. The payload rides below the
  // key and leaves the root one multiplexer after the last comparison, which
  // keeps the event off the grant decode.
  function automatic logic [KeyW-1:0] make_key(logic valid, logic [AgeBits-1:0] age,
                                               logic [ReqW-1:0] requester, logic completion);
    return {valid, age, ~requester, completion};
  endfunction

  logic [Leaves-1:0][NodeW-1:0] leaf;

  always_comb begin
    leaf = '0;
    for (int unsigned r = 0; r < NumReq; r++) begin
      leaf[r] = {make_key(head_valid_i[r], head_age_i[r], ReqW'(r), 1'b0), head_data_i[r]};
      leaf[NumReq+r] = {
        make_key(compl_valid_i[r], compl_age_i[r], ReqW'(r), 1'b1), compl_data_i[r]
      };
    end
    leaf[CmdLeaf] = {make_key(cmd_valid_i, cmd_age_i, ReqW'(NumReq), 1'b0), cmd_data_i};
  end

  // ==========================================================================
  // Comparison tree
  // ==========================================================================
  for (genvar level = 0; level <= Levels; level++) begin : g_level
    localparam int unsigned Width = Leaves >> level;

    logic [Width-1:0][NodeW-1:0] node;

    if (level == 0) begin : g_leaf
      assign node = leaf;
    end else begin : g_node
      for (genvar index = 0; index < Width; index++) begin : g_max
        logic [NodeW-1:0] left;
        logic [NodeW-1:0] right;
        logic             take_left;

        assign left        = g_level[level-1].node[2*index];
        assign right       = g_level[level-1].node[2*index+1];
        assign take_left   = left[NodeW-1-:KeyW] > right[NodeW-1-:KeyW];
        assign node[index] = take_left ? left : right;
      end
    end
  end

  // ==========================================================================
  // Grants
  // ==========================================================================
  logic [KeyW-1:0] win_key;
  logic [ReqW-1:0] win_req;
  logic            win_compl;
  logic            accept;

  assign win_key   = g_level[Levels].node[0][NodeW-1-:KeyW];
  assign win_req   = ~win_key[ReqW:1];
  assign win_compl = win_key[0];
  assign accept    = win_key[KeyW-1] && !busy_i;

  always_comb begin
    for (int unsigned r = 0; r < NumReq; r++) begin
      head_grant_o[r]  = accept && (win_req == ReqW'(r)) && !win_compl;
      compl_grant_o[r] = accept && (win_req == ReqW'(r)) && win_compl;
    end
    cmd_grant_o = accept && (win_req == ReqW'(NumReq));
  end

  assign win_valid_o = accept;
  assign win_req_o   = cmd_grant_o ? '0 : IdW'(win_req);
  assign win_compl_o = win_compl;
  assign win_data_o  = g_level[Levels].node[0][PayloadW-1:0];

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  logic [NumCand-1:0] grants;
  logic [NumCand-1:0] valids;

  assign grants = {cmd_grant_o, compl_grant_o, head_grant_o};
  assign valids = {cmd_valid_i, compl_valid_i, head_valid_i};

  assert property ($onehot0(grants))
  else $error("lock-bank grant not one-hot");

  assert property ((grants & ~valids) == '0)
  else $error("lock-bank grant without candidate");

  assert property (busy_i |-> grants == '0)
  else $error("grant to a busy lock bank");

  assert property (!busy_i && valids != '0 |-> grants != '0)
  else $error("idle lock bank left a candidate waiting");

  logic [AgeBits-1:0] win_age;

  assign win_age = win_key[KeyW-2-:AgeBits];

  assert property (accept && cmd_valid_i |-> cmd_age_i <= win_age)
  else $error("grant ahead of an older supervisor command");

  for (genvar r = 0; r < NumReq; r++) begin : g_order
    assert property (accept && head_valid_i[r] |-> head_age_i[r] <= win_age)
    else $error("grant ahead of an older port head");

    assert property (accept && compl_valid_i[r] |-> compl_age_i[r] <= win_age)
    else $error("grant ahead of an older completion");

    assert property (head_grant_o[r] && compl_valid_i[r] |-> head_age_i[r] > compl_age_i[r])
    else $error("port head taken ahead of its own completion of equal age");
  end
`endif

endmodule
