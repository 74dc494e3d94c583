package mrb_rowlock_pkg;
  import mrb_pkg::*;

  // row lock key, one lock applies to the row in every version of its table
  typedef struct packed {
    table_t table_id;
    row_t   row;
  } lock_key_t;

  // one waiting lock in request order, host or optimizer ticket
  typedef struct packed {
    logic        host;
    opt_ticket_t ticket;
  } order_t;

  function automatic lock_key_t key_of(input table_t table_id, input row_t row);
    return '{table_id: table_id, row: row};
  endfunction

endpackage
