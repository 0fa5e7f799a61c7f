// Cover points of the tracker's window steps.

module pmr_track_seq_cover (
    clk,
    rst_n,
    win_drop,
    in_move,
    in_center,
    in_save,
    in_out,
    in_read_probe,
    in_write_probe,
    in_return,
    in_read_back,
    in_slot,
    slot_exit
);

  input clk;
  input rst_n;
  input win_drop;
  input in_move;  // step 1
  input in_center;  // step 2 and its drain
  input in_save;  // step 3
  input in_out;  // step 4
  input in_read_probe;  // step 5, read window
  input in_write_probe;  // step 5, write window
  input in_return;  // step 6
  input in_read_back;  // step 7
  input in_slot;
  input slot_exit;  // mode exit taken after a slot

  // EARLY DROP OF MAINT_ACK BY STEP
  c_drop_move :
  cover property (@(posedge clk) disable iff (!rst_n) win_drop && in_move);

  c_drop_center :
  cover property (@(posedge clk) disable iff (!rst_n) win_drop && in_center);

  c_drop_save :
  cover property (@(posedge clk) disable iff (!rst_n) win_drop && in_save);

  c_drop_out :
  cover property (@(posedge clk) disable iff (!rst_n) win_drop && in_out);

  c_drop_read_probe :
  cover property (@(posedge clk) disable iff (!rst_n) win_drop && in_read_probe);

  c_drop_write_probe :
  cover property (@(posedge clk) disable iff (!rst_n) win_drop && in_write_probe);

  c_drop_return :
  cover property (@(posedge clk) disable iff (!rst_n) win_drop && in_return);

  c_drop_read_back :
  cover property (@(posedge clk) disable iff (!rst_n) win_drop && in_read_back);

  c_drop_slot :
  cover property (@(posedge clk) disable iff (!rst_n) win_drop && in_slot);

  // MODE LEFT OPEN BY AN ABORTED SLICE
  c_slot_exit :
  cover property (@(posedge clk) disable iff (!rst_n) slot_exit);

endmodule

// The steps are named by the sequencer's own state encoding.
bind pmr_track_seq pmr_track_seq_cover u_track_seq_cover (
    .clk(clk),
    .rst_n(rst_n),
    .win_drop(win_drop),
    .in_move(state_q == ST_MOVE),
    .in_center((state_q == ST_CENTER) || (state_q == ST_CDRAIN)),
    .in_save(state_q == ST_SAVE),
    .in_out(state_q == ST_OUT),
    .in_read_probe((state_q == ST_RCMD) || (state_q == ST_RDRAIN) || (state_q == ST_RNEXT) ||
                   (state_q == ST_RSTEP)),
    .in_write_probe((state_q == ST_WCMD) || (state_q == ST_WDRAIN) || (state_q == ST_WNEXT) ||
                    (state_q == ST_WSTEP)),
    .in_return(state_q == ST_WRET),
    .in_read_back((state_q == ST_BCMD) || (state_q == ST_BDRAIN)),
    .in_slot(state_q == ST_SLOT),
    .slot_exit((state_q == ST_SEXIT) && cmd_fire)
);
