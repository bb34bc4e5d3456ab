module rb_intake_blank_chk
  import rb_intake_pkg::*;
#(
    parameter int unsigned PATHS = 1
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic [PATHS-1:0]                   enable,
    input logic [PATHS-1:0][BLANK_HOLD_W-1:0] hold,
    input logic [PATHS-1:0][BLANK_HOLD_W-1:0] count,
    input logic [PATHS-1:0][   BLANKED_W-1:0] blanked
);

  for (genvar p = 0; p < PATHS; p++) begin : g_path
    a_hold_bound :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && count[p] != '0 |-> count[p] <= $past(
        hold[p]
    ) || count[p] < $past(
        count[p]
    ))
    else $error("intake: blank hold count of path %0d above its setting", p);

    a_off_idle :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && $past(
        !enable[p]
    ) |-> count[p] == '0 && $stable(
        blanked[p]
    ))
    else $error("intake: blanker of path %0d moved while off", p);

    a_count_step :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) |-> blanked[p] - $past(
        blanked[p]
    ) <= BLANKED_W'(1))
    else $error("intake: blank count of path %0d stepped by more than one", p);
  end

endmodule
