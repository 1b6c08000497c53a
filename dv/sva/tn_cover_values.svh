`ifndef TN_COVER_VALUES_SVH
`define TN_COVER_VALUES_SVH

// The copies of a cover in a generate loop share one coverage point in the
// simulator, so these macros spell out one cover per value.
`define TN_COVER_VALUE(name, cond, field, value) \
  name``_``value : cover property (@(posedge clk) disable iff (!rst_n) (cond) && (field) == value);
`define TN_COVER_VALUES2(name, cond, field) \
  `TN_COVER_VALUE(name, cond, field, 0) \
  `TN_COVER_VALUE(name, cond, field, 1)
`define TN_COVER_VALUES3(name, cond, field) \
  `TN_COVER_VALUES2(name, cond, field) \
  `TN_COVER_VALUE(name, cond, field, 2)
`define TN_COVER_VALUES4(name, cond, field) \
  `TN_COVER_VALUES3(name, cond, field) \
  `TN_COVER_VALUE(name, cond, field, 3)
`define TN_COVER_VALUES8(name, cond, field) \
  `TN_COVER_VALUES4(name, cond, field) \
  `TN_COVER_VALUE(name, cond, field, 4) \
  `TN_COVER_VALUE(name, cond, field, 5) \
  `TN_COVER_VALUE(name, cond, field, 6) \
  `TN_COVER_VALUE(name, cond, field, 7)
`define TN_COVER_VALUES15(name, cond, field) \
  `TN_COVER_VALUES8(name, cond, field) \
  `TN_COVER_VALUE(name, cond, field, 8) \
  `TN_COVER_VALUE(name, cond, field, 9) \
  `TN_COVER_VALUE(name, cond, field, 10) \
  `TN_COVER_VALUE(name, cond, field, 11) \
  `TN_COVER_VALUE(name, cond, field, 12) \
  `TN_COVER_VALUE(name, cond, field, 13) \
  `TN_COVER_VALUE(name, cond, field, 14)

`endif
