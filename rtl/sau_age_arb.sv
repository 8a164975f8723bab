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
  output payload_t                            win_data_o
);

  // ==========================================================================
  // Parameters
  // ==========================================================================
  localparam int unsigned PayloadW = $bits(payload_t);
  localparam int unsigned NumCand = 2 * NumReq + 1;
  localparam int unsigned CmdCand = 2 * NumReq;

  // ==========================================================================
  // Candidates in tie-break order
  // ==========================================================================
  // Candidate 2r is the completion of requester r, 2r+1 its port head and
  // the last one the supervisor command. At equal age the lower index wins,
  // which is the order of lower requester first and completion before head.
  logic [NumCand-1:0]               valid;
  logic [NumCand-1:0][ AgeBits-1:0] age;
  logic [NumCand-1:0][PayloadW-1:0] data;

  always_comb begin
    for (int unsigned r = 0; r < NumReq; r++) begin
      valid[2*r]   = compl_valid_i[r];
      age[2*r]     = compl_age_i[r];
      data[2*r]    = compl_data_i[r];
      valid[2*r+1] = head_valid_i[r];
      age[2*r+1]   = head_age_i[r];
      data[2*r+1]  = head_data_i[r];
    end
    valid[CmdCand] = cmd_valid_i;
    age[CmdCand]   = cmd_age_i;
    data[CmdCand]  = cmd_data_i;
  end

  // ==========================================================================
  // Pairwise order
  // ==========================================================================
  // Ages are registers upstream, so every pair is compared while the head
  // decode is still settling. The grant then waits on the valids only.
  logic [NumCand-1:0][NumCand-1:0] beats;

  always_comb begin
    beats = '0;
    for (int unsigned i = 0; i < NumCand; i++) begin
      for (int unsigned j = i + 1; j < NumCand; j++) begin
        beats[i][j] = age[i] >= age[j];
        beats[j][i] = !beats[i][j];
      end
    end
  end

  // ==========================================================================
  // Grants
  // ==========================================================================
  // Reductions are written on whole vectors, so synthesis builds balanced
  // trees instead of chains in loop order.
  logic [NumCand-1:0][NumCand-1:0] clear;
  logic [NumCand-1:0]              grant;

  always_comb begin
    for (int unsigned i = 0; i < NumCand; i++) begin
      for (int unsigned j = 0; j < NumCand; j++) begin
        clear[i][j] = (i == j) || !valid[j] || beats[i][j];
      end
      grant[i] = valid[i] && (&clear[i]) && !busy_i;
    end
  end

  always_comb begin
    for (int unsigned r = 0; r < NumReq; r++) begin
      compl_grant_o[r] = grant[2*r];
      head_grant_o[r]  = grant[2*r+1];
    end
    cmd_grant_o = grant[CmdCand];
  end

  // ==========================================================================
  // Winner
  // ==========================================================================
  logic [PayloadW-1:0][NumCand-1:0] data_column;
  logic [     IdW-1:0][ NumReq-1:0] req_column;
  logic [  NumReq-1:0]              req_grant;
  logic [PayloadW-1:0]              win_bits;
  logic [     IdW-1:0]              win_req;

  always_comb begin
    for (int unsigned r = 0; r < NumReq; r++) begin
      req_grant[r] = grant[2*r] || grant[2*r+1];
    end
    for (int unsigned k = 0; k < PayloadW; k++) begin
      for (int unsigned i = 0; i < NumCand; i++) begin
        data_column[k][i] = data[i][k] && grant[i];
      end
      win_bits[k] = |data_column[k];
    end
    for (int unsigned k = 0; k < IdW; k++) begin
      for (int unsigned r = 0; r < NumReq; r++) begin
        req_column[k][r] = r[k] && req_grant[r];
      end
      win_req[k] = |req_column[k];
    end
  end

  assign win_valid_o = (|valid) && !busy_i;
  assign win_req_o   = win_req;
  assign win_data_o  = payload_t'(win_bits);

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  logic [AgeBits-1:0] win_age;

  always_comb begin
    win_age = '0;
    for (int unsigned i = 0; i < NumCand; i++) begin
      win_age |= age[i] & {AgeBits{grant[i]}};
    end
  end

  assert property ($onehot0(grant))
  else $error("lock-bank grant not one-hot");

  assert property ((grant & ~valid) == '0)
  else $error("lock-bank grant without candidate");

  assert property (busy_i |-> grant == '0)
  else $error("grant to a busy lock bank");

  assert property (!busy_i && valid != '0 |-> grant != '0)
  else $error("idle lock bank left a candidate waiting");

  assert property (win_valid_o == (grant != '0))
  else $error("winner valid without a grant");

  assert property (win_valid_o && cmd_valid_i |-> cmd_age_i <= win_age)
  else $error("grant ahead of an older supervisor command");

  for (genvar r = 0; r < NumReq; r++) begin : g_order
    assert property (win_valid_o && head_valid_i[r] |-> head_age_i[r] <= win_age)
    else $error("grant ahead of an older port head");

    assert property (win_valid_o && compl_valid_i[r] |-> compl_age_i[r] <= win_age)
    else $error("grant ahead of an older completion");

    assert property (head_grant_o[r] && compl_valid_i[r] |-> head_age_i[r] > compl_age_i[r])
    else $error("port head taken ahead of its own completion of equal age");
  end
`endif

endmodule
