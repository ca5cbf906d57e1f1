// Types shared by the scheduler's units
package irb_sched_pkg;
  import irb_pkg::*;

  typedef logic [DC_MAX-1:0][BANK_DEPTH-1:0] col_mask_t;

  typedef enum logic [1:0] {
    ISS_IDLE,
    ISS_WAIT,
    ISS_LAUNCH,
    ISS_RUN
  } iss_state_e;

  // A row as the issuer's queue holds it
  typedef struct packed {
    row_t              row;
    col_t [DC_MAX-1:0] cols;
    row_idx_t          pos;
    iter_t             iter;
    prow_t             slot;
  } queued_row_t;

  // A row as its announcement carries it
  typedef struct packed {
    row_t              row;
    col_t [DC_MAX-1:0] cols;
    row_idx_t          pos;
  } prep_t;

  // Job registers of a context
  typedef struct packed {
    slot_t          slot;
    logic [ROW_W:0] m;
    field_e         field;
    dc_t            dc_max;
    lrow_t          l_row;
    lrow_t          t_row;
    lrow_t          start_lat;
    iter_t          max_iter;
    ts_t            deadline;
    pipe_t          offset;
  } job_t;

  function automatic col_mask_t mask_of(dc_t dc, edge_t [DC_MAX-1:0] edges);
    mask_of = '0;
    for (int l = 0; l < DC_MAX; l++) begin
      if (dc_t'(l) < dc) mask_of[edges[l].bank][edges[l].addr] = 1'b1;
    end
  endfunction

  function automatic pipe_t pipe_of(pipe_t pos_low, pipe_t offset);
    return pipe_t'((PIPE_W + 1)'(pos_low) + (PIPE_W + 1)'(offset));
  endfunction

endpackage
