// ============================================================================
// kpm_dpi_pkg.sv : PCS timestamp reference model imports
// ============================================================================
package kpm_dpi_pkg;

  // ==========================================================================
  // Line generator
  // ==========================================================================
  import "DPI-C" function chandle kpm_line_new(input int seed);

  import "DPI-C" function void kpm_line_mode(input chandle h, input int fec,
                                             input int scramble,
                                             input int marker_period);

  import "DPI-C" function void kpm_line_frame(input chandle h, input int length,
                                              input int start_type,
                                              input int idle_blocks);

  import "DPI-C" function void kpm_line_block(input chandle h, input int header,
                                              input longint unsigned clear_payload);

  import "DPI-C" function void kpm_line_next(input chandle h, output bit valid,
                                             output bit [1:0] header,
                                             output longint unsigned payload,
                                             output bit mark, output int slot,
                                             output longint block_id);

  import "DPI-C" function int kpm_line_delta(input chandle h, input longint block_id,
                                             input int lane);

  import "DPI-C" function int kpm_line_pending(input chandle h);

  // ==========================================================================
  // Channel predictor
  // ==========================================================================
  import "DPI-C" function chandle kpm_chan_new(input int receive);

  import "DPI-C" function void kpm_chan_reset(input chandle h);

  import "DPI-C" function void kpm_chan_config(input chandle h, input int fec,
                                               input int bypass, input int configured);

  import "DPI-C" function int kpm_chan_step(input chandle h, input bit valid,
                                            input bit [1:0] header,
                                            input longint unsigned payload,
                                            input bit mark, input bit align,
                                            input int phase, output int point_flags,
                                            output int point_slot, output int point_lane);

  import "DPI-C" function int kpm_chan_delta(input chandle h, input int fec,
                                             input int slot, input int lane,
                                             input int x);

  import "DPI-C" function int kpm_chan_pop_delta(input chandle h, output int delta,
                                                output int x);

  import "DPI-C" function longint kpm_chan_counter(input chandle h, input int index);

  import "DPI-C" function void kpm_chan_clear_counters(input chandle h);

  import "DPI-C" function int kpm_chan_tracker(input chandle h);

  import "DPI-C" function longint unsigned kpm_chan_last_clear(input chandle h);

  // ==========================================================================
  // Stamp arithmetic and accuracy
  // ==========================================================================
  import "DPI-C" function longint unsigned kpm_spec_stamp(input int receive,
                                                          input longint unsigned time_value,
                                                          input int delay, input int count);

  import "DPI-C" function real kpm_formula_error(input int receive,
                                                 input longint unsigned stamp,
                                                 input longint unsigned time_value,
                                                 input int delay, input int count);

  import "DPI-C" function real kpm_line_error(input int receive,
                                              input longint unsigned stamp,
                                              input longint cycle_fs, input int delay,
                                              input int phase, input int delta,
                                              input real ppm);

  import "DPI-C" function real kpm_line_budget(input int receive, input int count,
                                               input int delay, input real ppm);

endpackage
