// ============================================================================
// mdc_sched.vh : pick classes of the scheduler heads
// ============================================================================

/* verilator lint_off UNUSEDPARAM */
// ----------------------------------------------------------------------------
// Classes, highest first
// ----------------------------------------------------------------------------
localparam SCHED_RANK_W = 3;
localparam [SCHED_RANK_W-1:0] RANK_STARVE    = 3'd5;
localparam [SCHED_RANK_W-1:0] RANK_URGENT    = 3'd4;
localparam [SCHED_RANK_W-1:0] RANK_COL       = 3'd3;
localparam [SCHED_RANK_W-1:0] RANK_ROW_CUR   = 3'd2;
localparam [SCHED_RANK_W-1:0] RANK_ROW_OTHER = 3'd1;
localparam [SCHED_RANK_W-1:0] RANK_NONE      = 3'd0;
/* verilator lint_on UNUSEDPARAM */

// A column command of the other direction that is neither starved nor urgent
// belongs to no class
function automatic [SCHED_RANK_W-1:0] sched_rank(input starve, input urgent, input hit,
                                                  input cur);
  if (starve) sched_rank = RANK_STARVE;
  else if (hit && urgent) sched_rank = RANK_URGENT;
  else if (hit && cur) sched_rank = RANK_COL;
  else if (!hit && cur) sched_rank = RANK_ROW_CUR;
  else if (!hit) sched_rank = RANK_ROW_OTHER;
  else sched_rank = RANK_NONE;
endfunction
