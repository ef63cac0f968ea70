// Types shared by the units inside the decoder core.
package gsk_core_pkg;

  typedef enum logic [1:0] {
    PassFrozen,
    PassInfo,
    PassCrc
  } gsk_pass_kind_e;

  // SCL DATAPATH TYPES (gsk_step_engine, gsk_node_unit, gsk_sequencer)
  typedef logic signed [gsk_pkg::IntLlrW-1:0] llr_t;

  typedef enum logic [2:0] {
    StepF,
    StepG,
    StepGZero,    // g with zero partial sums, for the repetition tree
    StepCopyLow,  // first half of the parent, for a node at the root
    StepCopyHigh
  } gsk_step_op_e;

  typedef struct packed {
    gsk_step_op_e               op;
    logic [gsk_pkg::NLog2W-1:0] stage;       // parent stage, 2^stage LLRs
    logic                       forward;     // parent is the previous single-word result
    logic                       node_alpha;  // result is the node input
    logic                       node_more;   // result continues the node input of the last step
    logic                       node_last;   // last step before the node decision
  } gsk_step_cmd_t;

  function automatic llr_t llr_abs(llr_t value);
    return value[gsk_pkg::IntLlrW-1] ? -value : value;
  endfunction

  // Min-sum f, zero when either input is zero.
  function automatic llr_t llr_f(llr_t a, llr_t b);
    llr_t magnitude;
    magnitude = (llr_abs(a) < llr_abs(b)) ? llr_abs(a) : llr_abs(b);
    return (a[gsk_pkg::IntLlrW-1] ^ b[gsk_pkg::IntLlrW-1]) ? -magnitude : magnitude;
  endfunction

  // g with symmetric saturation to the internal range.
  function automatic llr_t llr_g(llr_t a, llr_t b, logic u);
    logic signed [gsk_pkg::IntLlrW:0] sum;
    sum = u ? (gsk_pkg::IntLlrW + 1)'(b) - (gsk_pkg::IntLlrW + 1)'(a)
            : (gsk_pkg::IntLlrW + 1)'(b) + (gsk_pkg::IntLlrW + 1)'(a);
    if (sum > (gsk_pkg::IntLlrW + 1)'(gsk_pkg::IntLlrMax)) return llr_t'(gsk_pkg::IntLlrMax);
    if (sum < -(gsk_pkg::IntLlrW + 1)'(gsk_pkg::IntLlrMax)) return -llr_t'(gsk_pkg::IntLlrMax);
    return llr_t'(sum);
  endfunction

  // EARLY-TERMINATION LIMIT (gsk_path_ctrl, gsk_limit_terms)
  localparam int unsigned LimitProductW = gsk_pkg::ScaleW + gsk_pkg::FactorW;  // S times a factor
  localparam int unsigned LimitStepW = 14;  // S is at most 63 N, so the step is at most 63 x 255
  localparam int unsigned LimitW = LimitProductW + 2;  // step sums past the last leaf stay unwrapped
  localparam int unsigned LimitLeafW = gsk_pkg::NIndexW + 2;  // a leaf plus one step

  typedef logic [LimitW-1:0] limit_t;  // 1/256 metric units

endpackage
