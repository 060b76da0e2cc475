// Types shared by the submodules of the tag table.
package tdy_tag_pkg;

  // Entry state
  typedef enum logic [1:0] {
    ST_FREE = 2'd0,
    ST_PEND = 2'd1,
    ST_CRS_WAIT = 2'd2,
    ST_QUAR = 2'd3
  } tdy_tag_state_e;

  // Events on the update port
  typedef enum logic [2:0] {
    EV_END = 3'd0,
    EV_CRS = 3'd1,
    EV_FLUSH = 3'd2,
    EV_TIMEOUT = 3'd3,
    EV_QUAR_EXPIRE = 3'd4,
    EV_RESEND = 3'd5,
    EV_CRS_LIMIT = 3'd6
  } tdy_tag_event_e;

endpackage
