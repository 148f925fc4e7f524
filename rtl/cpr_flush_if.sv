// =============================================================================
// cpr_flush_if.sv : control to stream flush command
// =============================================================================

// cmd_valid is a one-cycle pulse, answered by one cmd_ack pulse a few cycles
// later, with cmd_error high when the command was refused.
interface cpr_flush_if;
  import cpr_pkg::*;

  logic    cmd_valid;
  stream_t cmd_stream;
  logic    cmd_ack;
  logic    cmd_error;
  logic    running;

  modport ctrl(output cmd_valid, output cmd_stream, input cmd_ack, input cmd_error, input running);

  modport stream_side(
      input cmd_valid,
      input cmd_stream,
      output cmd_ack,
      output cmd_error,
      output running
  );
endinterface
