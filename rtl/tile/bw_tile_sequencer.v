// Sequencer of the PATH operations BEGIN, GATHER, DECIDE and EMIT.
module bw_tile_sequencer (
    input  wire         clk,
    input  wire         rst_n,
    /* verilator lint_off SYMRSVDWORD */
    input  wire         abort,             // name fixed by the top level
    /* verilator lint_on SYMRSVDWORD */
    input  wire         job_start,
    // operations
    input  wire         op_valid,
    output wire         op_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [127:0] op_desc,           // opcode, lengths, pixel count and reserved fields
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [  2:0] op_tag,
    input  wire         op_skip,
    output reg  [127:0] instr,
    output reg  [  4:0] state,
    output reg          ret_valid,
    output reg  [  2:0] ret_tag,
    output reg  [  4:0] ret_fault,
    output reg  [  1:0] path,
    output reg          perf_l0,
    output reg          perf_l1,
    output reg          perf_full,
    // geometry and queue
    input  wire         begin_legal,
    input  wire         geometry_settled,
    output wire         begin_load,
    output reg          queue_build,
    input  wire         build_done,
    output reg          queue_start,
    input  wire         queue_running,
    input  wire         pixel_valid,
    input  wire         pixel_beyond,
    input  wire [  3:0] probe_count,
    output wire         queue_next,
    // pixel loop
    output reg  [  6:0] pixel,
    output reg  [  3:0] slice,
    input  wire [  3:0] slices,
    input  wire         in_band,
    input  wire         gather_dest_ok,
    output wire         gather_capture,    // the pixel's coordinates go into the queue rows
    output reg  [  1:0] coord_word,
    input  wire         depth_ok,
    input  wire         row_ok,
    output wire [  2:0] want_word,
    // scratchpad lane
    output reg          read_want,
    output reg  [  1:0] read_kind,
    input  wire         read_fire,
    input  wire         write_fire,
    input  wire [  2:0] inflight,
    input  wire         port_queue_busy,
    input  wire         port_write_busy,
    input  wire         depth_return,
    input  wire         stats_return,
    output reg          stats_loaded,
    // decision
    input  wire [  1:0] decided,
    input  wire [ 31:0] stat_var,
    input  wire [ 31:0] stat_mean,
    input  wire [ 31:0] stat_std,
    output reg  [ 31:0] tile_var,
    output reg  [ 31:0] tile_mean,
    output reg  [ 31:0] tile_std,
    // Gaussian unit
    output reg          gin_valid,
    input  wire         gin_ready,
    output wire         emit_take,         // an item goes to the Gaussian unit
    input  wire         gout_valid,
    output wire         gout_ready,
    input  wire         gout_fault,
    // L0 and L1 emission
    output reg          emit_sparse,
    output wire         probe_take,
    output wire         absorb_pixel,
    input  wire         sparse_read_want,
    input  wire         probes_loaded,
    input  wire         probe_zero,
    input  wire         absorb_drop,
    input  wire         absorb_next,
    output reg          tile_start,
    output reg          probes_ready,
    output reg          fin_start,
    input  wire         saes_idle,
    input  wire         saes_drained,
    input  wire         saes_alias_valid,
    input  wire         saes_fin_done,
    // writer
    input  wire         wr_in_ready,
    input  wire         wr_flush_done,
    input  wire [  1:0] wr_flush_resp
);

  // Only some of the shared definitions are used here.
  `include "bw_defs.vh"
  `include "bw_tile.vh"

`ifdef BW_TILE_NO_SPARSE
  localparam SPARSE_ON = 0;
`else
  localparam SPARSE_ON = (BW_HAS_SAES != 0);
`endif

  // OPERATION FIELDS
  reg [2:0] tag;
  wire [6:0] npix = instr[BW_I_NPIX+:7];
  wire [12:0] w_len = instr[BW_I_W_LEN+:13];
  wire op_batch_high = instr[BW_I_OPS+4];
  wire op_last = instr[BW_I_OPS+5];
  reg [4:0] fault;

  // PIXEL LOOP
  reg begin_armed;
  reg depth_loaded;
  reg depth_pending;
  reg [2:0] depth_word;
  reg [6:0] issued;
  reg [6:0] returned;
  reg probes_held;
  wire [6:0] pixel_limit = (state == BW_TILE_ST_EMIT && emit_sparse) ? {3'd0, probe_count} : npix;
  wire starting = queue_start || !queue_running;
  wire pixels_left = (pixel < pixel_limit);

  assign want_word  = pixel[6:4];
  assign begin_load = (state == BW_TILE_ST_BEGIN) && !begin_armed && begin_legal && !abort;

  wire depth_ready = depth_loaded && (depth_word == want_word);
  wire gather_step = (state == BW_TILE_ST_GATHER) && !starting && pixels_left && pixel_valid;
  wire gather_last_slice = (slice == slices - 4'd1);
  wire gather_slice_done = read_fire || !gather_dest_ok;
  wire gather_advance = gather_step && (pixel_beyond || !in_band || (gather_slice_done && gather_last_slice));
  wire        emit_item = (state == BW_TILE_ST_EMIT) && !starting && pixels_left && pixel_valid && !pixel_beyond &&
      row_ok && depth_ok && depth_ready;
  wire        emit_drop = (state == BW_TILE_ST_EMIT) && !starting && pixels_left && pixel_valid &&
      (pixel_beyond || !row_ok || !depth_ok);
  wire gin_take = !gin_valid || gin_ready;
  wire emit_advance = (emit_item && gin_take) || emit_drop;
  wire record_phase = (state == BW_TILE_ST_EMIT) || (state == BW_TILE_ST_RESULTS);

  assign queue_next = gather_advance || emit_advance || absorb_next;
  assign gather_capture = gather_step && !pixel_beyond && !abort;
  assign emit_take = emit_item && gin_take;
  assign probe_take = (state == BW_TILE_ST_EMIT) && emit_sparse && ((emit_item && gin_take) || emit_drop);
  assign absorb_pixel = (state == BW_TILE_ST_ABSORB) && !starting && pixels_left && pixel_valid;

  // Probe results of an L0 or L1 tile stay in the tile.
  assign gout_ready = record_phase && (emit_sparse || wr_in_ready);

  // READ REQUESTS
  always @(*) begin
    read_want = 1'b0;
    read_kind = BW_TILE_READ_GATHER;
    case (state)
      BW_TILE_ST_GATHER:
      read_want = !starting && pixels_left && pixel_valid && !pixel_beyond && in_band && gather_dest_ok;
      BW_TILE_ST_DECIDE: begin
        read_want = 1'b1;
        read_kind = BW_TILE_READ_STATS;
      end
      BW_TILE_ST_EMIT: begin
        read_want = !starting && pixels_left && !depth_pending && !depth_ready && depth_ok;
        read_kind = BW_TILE_READ_DEPTH;
      end
      BW_TILE_ST_PROBE_FEAT, BW_TILE_ST_ABSORB: begin
        read_want = sparse_read_want;
        read_kind = BW_TILE_READ_FEAT;
      end
      default: ;
    endcase
  end

  // RESERVED FIELDS
  // A nonzero reserved field, or a DECIDE without a statistics word, is an
  // illegal instruction also when the operation is skipped.
  reg reserved_bad;

  always @(*) begin
    case (op_desc[5:0])
      BW_OPC_PATH_BEGIN: reserved_bad = |op_desc[127:114];
      BW_OPC_PATH_GATHER: reserved_bad = |op_desc[127:112];
      BW_OPC_PATH_DECIDE: reserved_bad = (|op_desc[127:102]) || (op_desc[BW_I_RA_LEN+:13] == 13'd0);
      BW_OPC_PATH_EMIT: reserved_bad = |op_desc[127:108];
      default: reserved_bad = 1'b0;
    endcase
  end

  // STATE MACHINE
  assign op_ready = (state == BW_TILE_ST_IDLE) && !abort;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state         <= BW_TILE_ST_IDLE;
      path          <= BW_PATH_FULL;
      ret_valid     <= 1'b0;
      ret_tag       <= 3'd0;
      ret_fault     <= 5'd0;
      fault         <= 5'd0;
      queue_build   <= 1'b0;
      queue_start   <= 1'b0;
      begin_armed   <= 1'b0;
      depth_pending <= 1'b0;
      pixel         <= 7'd0;
      slice         <= 4'd0;
      coord_word    <= 2'd0;
      depth_loaded  <= 1'b0;
      depth_word    <= 3'd0;
      stats_loaded  <= 1'b0;
      issued        <= 7'd0;
      returned      <= 7'd0;
      gin_valid     <= 1'b0;
      perf_l0       <= 1'b0;
      perf_l1       <= 1'b0;
      perf_full     <= 1'b0;
      emit_sparse   <= 1'b0;
      tile_start    <= 1'b0;
      probes_ready  <= 1'b0;
      probes_held   <= 1'b0;
      fin_start     <= 1'b0;
      tile_var      <= 32'd0;
      tile_mean     <= 32'd0;
      tile_std      <= 32'd0;
    end else begin
      tile_start   <= 1'b0;
      probes_ready <= 1'b0;
      fin_start    <= 1'b0;
      ret_valid    <= 1'b0;
      queue_build  <= 1'b0;
      queue_start  <= 1'b0;
      perf_l0      <= 1'b0;
      perf_l1      <= 1'b0;
      perf_full    <= 1'b0;
      if (gin_valid && gin_ready) gin_valid <= 1'b0;
      if (depth_return) begin
        depth_loaded  <= 1'b1;
        depth_pending <= 1'b0;
      end
      if (stats_return) stats_loaded <= 1'b1;
      if (gout_valid && gout_ready) begin
        returned <= returned + 7'd1;
        if (gout_fault) fault[BW_FAULT_QUAT] <= 1'b1;
      end
      if (job_start) path <= BW_PATH_FULL;

      if (abort) begin
        state         <= BW_TILE_ST_IDLE;
        gin_valid     <= 1'b0;
        begin_armed   <= 1'b0;
        depth_pending <= 1'b0;
      end else begin
        case (state)
          BW_TILE_ST_IDLE: begin
            if (op_valid) begin
              instr        <= op_desc;
              tag          <= op_tag;
              fault        <= 5'd0;
              pixel        <= 7'd0;
              slice        <= 4'd0;
              issued       <= 7'd0;
              returned     <= 7'd0;
              coord_word   <= 2'd0;
              depth_loaded <= 1'b0;
              stats_loaded <= 1'b0;
              emit_sparse  <= 1'b0;
              if (reserved_bad) begin
                fault[BW_FAULT_ILLEGAL] <= 1'b1;
                state <= BW_TILE_ST_RETIRE;
              end else if (op_skip) begin
                state <= BW_TILE_ST_RETIRE;
              end else begin
                case (op_desc[5:0])
                  BW_OPC_PATH_BEGIN:  state <= BW_TILE_ST_BEGIN;
                  BW_OPC_PATH_GATHER: begin
                    state <= BW_TILE_ST_GATHER;
                    queue_start <= 1'b1;
                  end
                  BW_OPC_PATH_DECIDE: state <= BW_TILE_ST_DECIDE;
                  BW_OPC_PATH_EMIT: begin
                    state <= BW_TILE_ST_EMIT;
                    queue_start <= 1'b1;
                    if (SPARSE_ON && path != BW_PATH_FULL) begin
                      emit_sparse <= 1'b1;
                      if (op_desc[BW_I_OPS+:5] == 5'd0) begin
                        if (op_desc[BW_I_NPIX+:7] < {3'd0, probe_count}) begin
                          fault[BW_FAULT_ILLEGAL] <= 1'b1;
                          state <= BW_TILE_ST_RETIRE;
                        end else begin
                          probes_held <= 1'b0;
                          state <= BW_TILE_ST_SPARSE_WAIT;
                        end
                      end else if (!probes_held) begin
                        fault[BW_FAULT_ILLEGAL] <= 1'b1;
                        state <= BW_TILE_ST_RETIRE;
                      end else begin
                        state <= BW_TILE_ST_ABSORB;
                      end
                    end
                  end
                  default: begin
                    fault[BW_FAULT_ILLEGAL] <= 1'b1;
                    state <= BW_TILE_ST_RETIRE;
                  end
                endcase
              end
            end
          end

          BW_TILE_ST_BEGIN: begin
            if (!begin_armed) begin
              if (!begin_legal) begin
                fault[BW_FAULT_ILLEGAL] <= 1'b1;
                state <= BW_TILE_ST_RETIRE;
              end else begin
                queue_build <= 1'b1;
                begin_armed <= 1'b1;
                path        <= BW_PATH_FULL;
                probes_held <= 1'b0;
              end
            end else begin
              if (build_done && !queue_build && geometry_settled) begin
                begin_armed <= 1'b0;
                state       <= BW_TILE_ST_RETIRE;
              end
            end
          end

          BW_TILE_ST_GATHER: begin
            if (op_batch_high) fault[BW_FAULT_ILLEGAL] <= 1'b1;
            if (gather_step) begin
              if (pixel_beyond) fault[BW_FAULT_RANGE] <= 1'b1;
              if (!pixel_beyond && in_band && !gather_dest_ok) fault[BW_FAULT_RANGE] <= 1'b1;
              if (!pixel_beyond && in_band && gather_slice_done)
                slice <= gather_last_slice ? 4'd0 : slice + 4'd1;
              if (gather_advance) pixel <= pixel + 7'd1;
            end
            if (!starting && !pixels_left) state <= BW_TILE_ST_DRAIN;
          end

          BW_TILE_ST_DRAIN: begin
            if (inflight == 3'd0 && !port_queue_busy) state <= BW_TILE_ST_COORD;
          end

          BW_TILE_ST_COORD: begin
            if (w_len <= {11'd0, coord_word}) fault[BW_FAULT_RANGE] <= 1'b1;
            if (write_fire || w_len <= {11'd0, coord_word}) begin
              coord_word <= coord_word + 2'd1;
              if (coord_word == 2'd1) state <= BW_TILE_ST_RETIRE;
            end
          end

          BW_TILE_ST_DECIDE: begin
            if (read_fire) state <= BW_TILE_ST_DECIDE_WAIT;
          end

          BW_TILE_ST_DECIDE_WAIT: begin
            if (inflight == 3'd0 && !stats_return) begin
              path        <= decided;
              tile_var    <= stat_var;
              tile_mean   <= stat_mean;
              tile_std    <= stat_std;
              probes_held <= 1'b0;
              perf_l0     <= (decided == BW_PATH_L0);
              perf_l1     <= (decided == BW_PATH_L1);
              perf_full   <= (decided == BW_PATH_FULL);
              state       <= BW_TILE_ST_RETIRE;
            end
          end

          BW_TILE_ST_EMIT: begin
            if (op_batch_high) fault[BW_FAULT_ILLEGAL] <= 1'b1;
            if (read_fire) begin
              depth_loaded  <= 1'b0;
              depth_pending <= 1'b1;
              depth_word    <= want_word;
            end
            if (emit_drop) begin
              fault[BW_FAULT_RANGE] <= 1'b1;
              pixel <= pixel + 7'd1;
            end
            if (emit_item && gin_take) begin
              gin_valid <= 1'b1;
              issued    <= issued + 7'd1;
              pixel     <= pixel + 7'd1;
            end
            if (!starting && !pixels_left) state <= BW_TILE_ST_RESULTS;
          end

          BW_TILE_ST_RESULTS: begin
            if (!gin_valid && returned == issued) begin
              if (emit_sparse) state <= BW_TILE_ST_PROBE_FEAT;
              else state <= op_last ? BW_TILE_ST_TILE_END : BW_TILE_ST_FLUSH;
            end
          end

          BW_TILE_ST_PROBE_FEAT: begin
            if (probe_zero) fault[BW_FAULT_RANGE] <= 1'b1;
            if (probes_loaded && inflight == 3'd0) begin
              probes_ready <= 1'b1;
              probes_held  <= 1'b1;
              state        <= BW_TILE_ST_ABSORB;
            end
          end

          BW_TILE_ST_ABSORB: begin
            if (op_batch_high) fault[BW_FAULT_ILLEGAL] <= 1'b1;
            if (absorb_drop) fault[BW_FAULT_RANGE] <= 1'b1;
            if (absorb_next) pixel <= pixel + 7'd1;
            if (!starting && !pixels_left) state <= BW_TILE_ST_SETTLE;
          end

          BW_TILE_ST_SPARSE_WAIT: begin
            if (saes_idle) begin
              tile_start  <= 1'b1;
              queue_start <= 1'b1;
              state       <= BW_TILE_ST_EMIT;
            end
          end

          // The batch ends once its aliases are out. Its last pixels may still
          // be accumulating, and the next batch's pixels follow them.
          BW_TILE_ST_SETTLE: begin
            if (saes_drained && !saes_alias_valid) begin
              if (op_last) begin
                fin_start <= 1'b1;
                state     <= BW_TILE_ST_REPS;
              end else begin
                state <= BW_TILE_ST_FLUSH;
              end
            end
          end

          BW_TILE_ST_REPS: begin
            if (saes_fin_done) state <= BW_TILE_ST_TILE_END;
          end

          BW_TILE_ST_TILE_END: begin
            if (wr_in_ready) state <= BW_TILE_ST_FLUSH;
          end

          BW_TILE_ST_FLUSH: begin
            if (wr_in_ready) state <= BW_TILE_ST_FLUSH_WAIT;
          end

          BW_TILE_ST_FLUSH_WAIT: begin
            if (wr_flush_done) begin
              if (wr_flush_resp == BW_RESP_SLVERR) fault[BW_FAULT_SLVERR] <= 1'b1;
              if (wr_flush_resp == BW_RESP_DECERR) fault[BW_FAULT_DECERR] <= 1'b1;
              state <= BW_TILE_ST_RETIRE;
            end
          end

          // A write still held in the lane must reach the scratchpad before
          // the scoreboard releases its range.
          BW_TILE_ST_RETIRE: begin
            if (!port_write_busy) begin
              ret_valid <= 1'b1;
              ret_tag   <= tag;
              ret_fault <= fault;
              state     <= BW_TILE_ST_IDLE;
            end
          end

          default: state <= BW_TILE_ST_IDLE;
        endcase
      end
    end
  end

endmodule
