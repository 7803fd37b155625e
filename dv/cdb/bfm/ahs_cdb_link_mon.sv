// ============================================================================
// ahs_cdb_link_mon.sv : link byte stream parser and frame checks
// ============================================================================
/*verilator coverage_off*/
module ahs_cdb_link_mon (
    input logic       clk,
    input logic [7:0] link_data,
    input logic       link_k
);
  import ahs_tb_pkg::*;
  import ahs_cdb_tb_pkg::*;

  typedef enum int {
    S_IDLE,
    S_COUNT,
    S_HITS,
    S_CRC_HIGH,
    S_CRC_LOW
  } state_t;

  state_t     state = S_IDLE;
  bit         after_comma = 1'b0;
  tb_frame_t frame;
  int         bytes_left = 0;
  bit [31:0]  word = '0;
  bit [15:0]  crc_seen = '0;
  longint     idle_run = 0;
  longint     last_start = -1;
  longint     start_gap_max = 0;
  bit         watching = 1'b0;

  // Back to the state after a reset of the block
  function automatic void restart();
    state          = S_IDLE;
    after_comma    = 1'b0;
    counter_expect = 8'd0;
    idle_run       = 0;
    last_start     = -1;
  endfunction

  // Longest interval between two frame starts since the last call
  function automatic longint take_start_gap();
    longint g;
    g = start_gap_max;
    start_gap_max = 0;
    return g;
  endfunction

  function automatic void error(input string what);
    link_errors++;
    check(1'b0, $sformatf("link: %s at cycle %0d", what, cycle));
    state       = S_IDLE;
    after_comma = 1'b0;
  endfunction

  always @(posedge clk) begin
    bit [7:0] data;
    bit       k;
    int       limit;
    data = link_data;
    k    = link_k;
    if (!link_watch) begin
      watching = 1'b0;
    end else if ($isunknown({link_data, link_k})) begin
      error("unknown byte");
    end else begin
      if (!watching) restart();
      watching = 1'b1;
      link_clocks++;
      if (state != S_IDLE) link_busy++;
      case (state)
        S_IDLE: begin
          if (k) begin
            if (data != K28_5) error($sformatf("K character 0x%02x other than K28.5", data));
            else begin
              after_comma = 1'b1;
              idle_run++;
              if (idle_run > link_gap_max) link_gap_max = idle_run;
            end
          end else if (!after_comma) begin
            error($sformatf("data byte 0x%02x outside a frame", data));
          end else begin
            link_busy += 2;
            idle_run             = 0;
            frame.counter        = data;
            frame.comma_cycle    = cycle - 1;
            frame.words.delete();
            if (last_start >= 0 && frame.comma_cycle - last_start > start_gap_max)
              start_gap_max = frame.comma_cycle - last_start;
            last_start = frame.comma_cycle;
            check(data == counter_expect,
                  $sformatf("link: frame counter 0x%02x, expected 0x%02x", data, counter_expect));
            counter_expect = data + 8'd1;
            state          = S_COUNT;
          end
        end
        S_COUNT: begin
          if (k) error("K character in the count byte");
          else begin
            frame.count     = int'(data[4:0]);
            frame.epoch_bit = data[7];
            limit = (cycle - frame_max_changed < 16 && frame_max_before > frame_max_now) ? frame_max_before :
                    frame_max_now;
            check(data[6:5] == 2'b00, $sformatf("link: count byte 0x%02x with bits 6:5 set", data));
            check(frame.count <= limit,
                  $sformatf("link: frame of %0d hits, FRAME_MAX %0d", frame.count, limit));
            bytes_left = 4 * frame.count;
            state      = (frame.count == 0) ? S_CRC_HIGH : S_HITS;
          end
        end
        S_HITS: begin
          if (k) error($sformatf("K character inside a frame, %0d hit bytes short", bytes_left));
          else begin
            word = {word[23:0], data};
            bytes_left--;
            if (bytes_left % 4 == 0) frame.words.push_back(word);
            if (bytes_left == 0) state = S_CRC_HIGH;
          end
        end
        S_CRC_HIGH: begin
          if (k) error("K character in the CRC");
          else begin
            crc_seen[15:8] = data;
            state          = S_CRC_LOW;
          end
        end
        S_CRC_LOW: begin
          if (k) error("K character in the CRC");
          else begin
            bit [15:0] expect_crc;
            crc_seen[7:0] = data;
            expect_crc = frame_crc(frame.counter, {frame.epoch_bit, 2'b00, 5'(frame.count)}, frame.words);
            check(crc_seen == expect_crc,
                  $sformatf("link: frame 0x%02x CRC 0x%04x, expected 0x%04x", frame.counter, crc_seen,
                            expect_crc));
            frame.end_cycle = cycle;
            link_frames++;
            link_hits += frame.count;
            if (frame.count == 0) link_empty_frames++;
            frames_q.push_back(frame);
            state       = S_IDLE;
            after_comma = 1'b0;
          end
        end
        default: state = S_IDLE;
      endcase
    end
  end

endmodule
