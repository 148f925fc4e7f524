// =============================================================================
// cpr_fdw_lanes_bind.sv : binds the lanes checker
// =============================================================================

bind cpr_fdw_lanes cpr_fdw_lanes_check #(
    .LANES_LATENCY(LANES_LATENCY)
) u_lanes_check (
    .clk         (clk),
    .rst_n       (rst_n),
    .data_valid  (data.valid),
    .data_ready  (data.ready),
    .data_data   (data.data),
    .data_header (data.header),
    .data_last   (data.last),
    .data_epoch  (data.epoch),
    .weight_valid(weight.valid),
    .weight_ready(weight.ready),
    .out_valid   (out.valid),
    .out_ready   (out.ready),
    .out_data    (out.data),
    .out_header  (out.header),
    .out_last    (out.last),
    .out_epoch   (out.epoch),
    .saturated   (saturated),
    .idle        (idle)
);
