// Bound checker for kg_counters, from the specification's Event counters section: each counter's
// next value follows its clear and event and saturates at all ones (checked on the next-state
// value, so a test that loads a counter directly stays checked), and is zero after reset.
module kg_counters_sva (
    input wire clk,
    input wire rst,
    input wire [4:0] event_inc,
    input wire [4:0] event_clear,
    input wire [159:0] event_count,
    input wire [159:0] count_next
);
  `include "kg_defs.vh"

  // Simulation-only checker state: the rules hold from the first reset edge, so this one flag
  // needs a known power-up value; the unit's own state never relies on one.
  /* verilator lint_off PROCASSINIT */
  logic seen_reset_reg = 1'b0;
  /* verilator lint_on PROCASSINIT */
  always_ff @(posedge clk) if (rst) seen_reset_reg <= 1'b1;

  genvar counter;
  generate
    for (counter = 0; counter < 5; counter++) begin : g_counter
      logic [31:0] value;
      logic [31:0] expected;
      assign value = event_count[counter*32+:32];
      // The clear acts first, then the event; all ones holds.
      assign expected = event_clear[counter] ? 32'(event_inc[counter])
          : ((event_inc[counter] && (value != 32'hFFFF_FFFF)) ? value + 32'd1 : value);

      a_counter_next :
      assert property (@(posedge clk) disable iff (rst || !seen_reset_reg)
          count_next[counter*32+:32] == expected)
      else
        $error(
            "counters: counter %0d goes to %h, expected %h",
            counter,
            count_next[counter*32+:32],
            expected
        );

      a_counter_reset :
      assert property (@(posedge clk) rst |=> (value == 32'd0))
      else $error("counters: counter %0d not zero after reset", counter);

      c_counter_saturated :
      cover property (@(posedge clk) disable iff (rst)
          event_inc[counter] && (value == 32'hFFFF_FFFF));
      c_counter_clear_with_event :
      cover property (@(posedge clk) disable iff (rst) event_inc[counter] && event_clear[counter]);
    end
  endgenerate

endmodule

bind kg_counters kg_counters_sva u_kg_counters_sva (
    .clk(clk),
    .rst(rst),
    .event_inc(event_inc),
    .event_clear(event_clear),
    .event_count(event_count),
    .count_next({
      g_counter[4].count_next,
      g_counter[3].count_next,
      g_counter[2].count_next,
      g_counter[1].count_next,
      g_counter[0].count_next
    })
);
