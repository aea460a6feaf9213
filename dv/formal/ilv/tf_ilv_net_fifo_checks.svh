// Order, count and pointer checks of FIFO index, shared by the ilv_net harnesses

      wire [SLOT_WIDTH-1:0] read_slot =
          dut.g_bank[index].read_row * COLUMNS + dut.g_bank[index].read_column;
      wire [SLOT_WIDTH-1:0] write_slot =
          dut.g_bank[index].write_row * COLUMNS + dut.g_bank[index].write_column;
      wire [SLOT_WIDTH-1:0] held_slots = wrap(write_slot + DEPTH - read_slot);
      wire [SLOT_WIDTH-1:0] followed_slot = wrap(read_slot + track_ahead);
      wire [WIDTH-1:0] followed = dut.g_bank[index].fifo_entry[followed_slot];
      wire mine = tracking && track_bank == index;

      always @(posedge clk) begin
        if (rst_n) begin
          a_write_when_held : assert (out_valid[index] == (model_count[index] != 0));
          a_no_overflow : assert (model_count[index] <= DEPTH);
          // the DUT state agrees with the model, which makes the proof inductive
          a_slots : assert (read_slot < DEPTH && write_slot < DEPTH);
          a_count : assert (dut.g_bank[index].entry_count == model_count[index]);
          a_pointers : assert (held_slots == wrap(model_count[index]));
          if (mine) begin
            a_followed_held : assert (track_ahead < model_count[index]);
            a_followed_stored : assert (followed == track_data);
          end
          if (mine && track_ahead == 0) begin
            a_written_once :
            assert (out_valid[index] && out_data[index*WIDTH+:WIDTH] == track_data);
          end
        end
      end
