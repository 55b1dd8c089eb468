module mar_array
  import mar_pkg::*;
#(
    parameter mar_cfg_t CFG = MAR_CFG_FULL,
    localparam int unsigned Dim = CFG.ARRAY_DIM
) (
    input logic clk,
    input logic rst_n,

    // operands
    input mar_operand_t [Dim-1:0] a_opd,
    input mar_mode_e    [Dim-1:0] a_mode,
    input logic         [Dim-1:0] a_valid,
    input logic         [Dim-1:0] a_first,
    input logic         [Dim-1:0] a_last,
    input mar_operand_t [Dim-1:0] b_opd,
    input logic         [Dim-1:0] b_valid,

    // drain out of the top edge
    output logic                             drain_valid,
    input  logic                             drain_ready,
    output logic [       Dim-1:0][ACC_W-1:0] drain_data,
    output logic [TILE_CNT_W-1:0]            drain_row,
    output logic                             drain_last,
    output logic                             drain_done,

    // quadrant power
    input  logic [QUADS-1:0] quad_rst_n,
    input  logic [QUADS-1:0] quad_iso,
    input  logic [QUADS-1:0] quad_clk_en,
    output logic [QUADS-1:0] quad_busy,

    output logic busy
);


  localparam int unsigned QuadDim = Dim / 2;
  localparam int unsigned GroupRows = (QuadDim < 4) ? QuadDim : 4;
  localparam int unsigned QuadGroups = QuadDim / GroupRows;
  localparam int unsigned Groups = QUADS * QuadGroups;
  localparam int unsigned QuadCols = 2;
  localparam int unsigned RowParts = 2;
  localparam int unsigned PartCells = QuadDim / RowParts;

  // cycles from the edge port to a captured sum, and from a drain issue to the cells
  localparam int unsigned EdgeStages = 1;
  localparam int unsigned IntStages = 3;
  localparam int unsigned FpStages = 6;
  localparam int unsigned CellStages = FpStages;
  localparam int unsigned TreeStages = 2;
  localparam int unsigned IntWait = EdgeStages + 2 * (Dim - 1) + IntStages - TreeStages - 1;
  localparam int unsigned FpWait = EdgeStages + 2 * (Dim - 1) + FpStages - TreeStages - 1;
  localparam int unsigned TimerW = $clog2(FpWait + 1);
  localparam int unsigned HistLen = Dim + QuadDim + FpStages - IntStages;
  localparam int unsigned RowW = $clog2(Dim);
  localparam int unsigned Slots = 2;

  // one row for each drain issue in flight, plus two so the chain never stalls
  localparam int unsigned DrainDepth = TreeStages + 2;
  localparam int unsigned CreditW = $clog2(DrainDepth + 1);

  typedef logic [Dim-1:0][ACC_W-1:0] drain_row_t;

  typedef struct packed {
    mar_operand_t opd;
    logic         valid;
    logic         first;
    logic         last;
    logic         acc;
    logic         slot;
    mar_mode_e    mode;
  } a_lane_t;

  typedef enum logic {
    SLOT_FREE,
    SLOT_FULL
  } slot_state_e;

  // edge registers
  a_lane_t      edge_a  [Dim];
  mar_operand_t edge_b  [Dim];
  logic         row_slot[Dim];

  for (genvar i = 0; i < Dim; i++) begin : g_edge_a
    logic      [OPD_W-1:0] data_q;
    logic                  zero_q;
    logic                  valid_q;
    logic                  first_q;
    logic                  last_q;
    logic                  acc_q;
    mar_mode_e             mode_q;

    // FP8 steps alternate accumulators from even on the first tag, integer steps use 0
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        zero_q  <= 1'b1;
        valid_q <= 1'b0;
        first_q <= 1'b0;
        last_q  <= 1'b0;
        acc_q   <= 1'b0;
        mode_q  <= MODE_I8I8;
      end else begin
        zero_q  <= !a_valid[i] || a_opd[i].zero;
        valid_q <= a_valid[i];
        first_q <= a_valid[i] && a_first[i];
        last_q  <= a_valid[i] && a_last[i];
        if (a_valid[i]) begin
          acc_q  <= (a_mode[i] == MODE_FP8) && !a_first[i] && !acc_q;
          mode_q <= a_mode[i];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (a_valid[i] && !a_opd[i].zero) data_q <= a_opd[i].data;
    end

    assign edge_a[i].opd.data = data_q;
    assign edge_a[i].opd.zero = zero_q;
    assign edge_a[i].valid    = valid_q;
    assign edge_a[i].first    = first_q;
    assign edge_a[i].last     = last_q;
    assign edge_a[i].acc      = acc_q;
    assign edge_a[i].slot     = row_slot[i];
    assign edge_a[i].mode     = mode_q;
  end

  // drain register of the tile in each edge register, copied down from row 0 so that rows left
  // idle in half and quarter shape stay in step with row 0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < Dim; i++) row_slot[i] <= 1'b1;
    end else begin
      if (a_valid[0] && a_first[0]) row_slot[0] <= !row_slot[0];
      for (int i = 1; i < Dim; i++) row_slot[i] <= row_slot[i-1];
    end
  end

  for (genvar j = 0; j < Dim; j++) begin : g_edge_b
    logic [OPD_W-1:0] data_q;
    logic             zero_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) zero_q <= 1'b1;
      else zero_q <= !b_valid[j] || b_opd[j].zero;
    end

    always_ff @(posedge clk) begin
      if (b_valid[j] && !b_opd[j].zero) data_q <= b_opd[j].data;
    end

    assign edge_b[j].data = data_q;
    assign edge_b[j].zero = zero_q;
  end

  // wavefront entering each quadrant at the port, and its history
  logic [QUADS-1:0]              quad_entry;
  logic [QUADS-1:0]              quad_first;
  logic [QUADS-1:0]              quad_last;
  logic [QUADS-1:0]              quad_slot;
  logic [QUADS-1:0][HistLen-1:0] hist_q;
  logic [QUADS-1:0][  HistLen:0] valid_seen;

  // column QuadDim sees a k-step one cycle after row QuadDim-1, whose edge register holds its tags
  assign quad_entry[0] = a_valid[0];
  assign quad_first[0] = a_valid[0] && a_first[0];
  assign quad_last[0]  = a_valid[0] && a_last[0];
  assign quad_slot[0]  = a_first[0] ? !row_slot[0] : row_slot[0];
  assign quad_entry[1] = b_valid[QuadDim];
  assign quad_first[1] = b_valid[QuadDim] && edge_a[QuadDim-1].first;
  assign quad_last[1]  = b_valid[QuadDim] && edge_a[QuadDim-1].last;
  assign quad_slot[1]  = row_slot[QuadDim-1];
  assign quad_entry[2] = a_valid[QuadDim];
  assign quad_first[2] = a_valid[QuadDim] && a_first[QuadDim];
  assign quad_last[2]  = a_valid[QuadDim] && a_last[QuadDim];
  assign quad_slot[2]  = row_slot[QuadDim-1];
  assign quad_entry[3] = a_valid[QuadDim] && b_valid[QuadDim];
  assign quad_first[3] = quad_entry[3] && a_first[QuadDim];
  assign quad_last[3]  = quad_entry[3] && a_last[QuadDim];
  assign quad_slot[3]  = row_slot[QuadDim-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_q <= '0;
    end else begin
      for (int q = 0; q < QUADS; q++) hist_q[q] <= {hist_q[q][HistLen-2:0], quad_entry[q]};
    end
  end

  for (genvar q = 0; q < QUADS; q++) begin : g_seen
    assign valid_seen[q] = {hist_q[q], quad_entry[q]};
  end

  // drain controller, tiles drain in the order of their last tags
  slot_state_e               slot_state_q  [Slots];
  logic        [ TimerW-1:0] slot_timer_q  [Slots];
  logic                      drain_ptr_q;
  logic        [   RowW-1:0] shift_count_q;
  logic        [CreditW-1:0] credit_q;
  logic                      drain_done_q;
  logic                      step_last;
  logic                      drain_issue;
  logic                      drain_end;
  logic                      drain_pop;

  assign step_last = a_valid[0] && a_last[0];

  // the timer runs from the last tag at row 0 until the bottom-right cell has captured its sum
  for (genvar x = 0; x < Slots; x++) begin : g_slot
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_state_q[x] <= SLOT_FREE;
        slot_timer_q[x] <= '0;
      end else if (step_last && quad_slot[0] == 1'(x)) begin
        slot_state_q[x] <= SLOT_FULL;
        slot_timer_q[x] <= (a_mode[0] == MODE_FP8) ? TimerW'(FpWait) : TimerW'(IntWait);
      end else if (drain_end && drain_ptr_q == 1'(x)) begin
        slot_state_q[x] <= SLOT_FREE;
      end else if (slot_timer_q[x] != '0) begin
        slot_timer_q[x] <= slot_timer_q[x] - 1'b1;
      end
    end
  end

  assign drain_issue = (slot_state_q[drain_ptr_q] == SLOT_FULL)
      && (slot_timer_q[drain_ptr_q] == '0) && (credit_q != '0);
  assign drain_end = drain_issue && (shift_count_q == RowW'(Dim - 1));
  assign drain_pop = drain_valid && drain_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_ptr_q   <= 1'b0;
      shift_count_q <= '0;
      credit_q      <= CreditW'(DrainDepth);
      drain_done_q  <= 1'b0;
    end else begin
      if (drain_issue) shift_count_q <= drain_end ? '0 : shift_count_q + 1'b1;
      if (drain_end) drain_ptr_q <= !drain_ptr_q;
      credit_q     <= credit_q - CreditW'(drain_issue) + CreditW'(drain_pop);
      drain_done_q <= drain_end;
    end
  end

  assign drain_done = drain_done_q;

  // per quadrant, a tile still filling the accumulators and the tiles waiting in the drain
  // registers, kept two cycles past their last shift issue
  logic [QUADS-1:0]            open_q;
  logic [QUADS-1:0][Slots-1:0] held_q;
  logic [QUADS-1:0]            tail_l1_q;
  logic [QUADS-1:0]            tail_l2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q    <= '0;
      held_q    <= '0;
      tail_l1_q <= '0;
      tail_l2_q <= '0;
    end else begin
      for (int q = 0; q < QUADS; q++) begin
        if (quad_last[q]) open_q[q] <= 1'b0;
        else if (quad_first[q]) open_q[q] <= 1'b1;
        for (int x = 0; x < Slots; x++) begin
          if (quad_last[q] && quad_slot[q] == 1'(x)) held_q[q][x] <= 1'b1;
          else if (drain_end && drain_ptr_q == 1'(x)) held_q[q][x] <= 1'b0;
        end
        tail_l1_q[q] <= drain_end && held_q[q][drain_ptr_q];
      end
      tail_l2_q <= tail_l1_q;
    end
  end

  // distribution, first level per row group
  //
  // The copies have the same inputs, so keep stops synthesis from merging them back into one
  // register that drives every cell.
  logic [Groups-1:0] group_shift_q;
  logic [Groups-1:0] group_slot_q;
  logic              push_q;

  for (genvar g = 0; g < Groups; g++) begin : g_group_drain
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        group_shift_q[g] <= 1'b0;
        group_slot_q[g]  <= 1'b0;
      end else begin
        group_shift_q[g] <= drain_issue;
        group_slot_q[g]  <= drain_ptr_q;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) push_q <= 1'b0;
    else push_q <= group_shift_q[0];
  end

  // quadrant clocks and resets
  logic quad_clk     [QUADS];
  logic quad_reset_n [QUADS];

  // Every gate opens while the engine is in reset, so that the flops behind it also reset in
  // simulation when rst_n is low from time zero and never shows a falling edge. The gates take
  // a register of the reset rather than rst_n itself, which would put the reset tree on a data
  // path into every enable.
  logic gate_reset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) gate_reset_q <= 1'b1;
    else gate_reset_q <= 1'b0;
  end

  for (genvar q = 0; q < QUADS; q++) begin : g_quad
    assign quad_reset_n[q] = rst_n && quad_rst_n[q];

    mar_clock_gate u_clock_gate (
        .clk    (clk),
        .en     (quad_clk_en[q] || gate_reset_q),
        .test_en(1'b0),
        .gclk   (quad_clk[q])
    );
  end

  // row groups, and the second level of distribution per row of a quadrant
  logic [Groups-1:0] group_active;
  logic [Groups-1:0] group_active_q;
  logic              group_clk      [Groups];
  logic              row_drain_shift[   Dim] [QuadCols*RowParts];
  logic              row_drain_slot [   Dim] [QuadCols*RowParts];
  logic              row_reset_n    [   Dim] [         QuadCols];

  for (genvar g = 0; g < Groups; g++) begin : g_group
    localparam int unsigned Quad = g / QuadGroups;
    localparam int unsigned Half = Quad % QuadCols;
    localparam int unsigned Row0 = ((Quad >= 2) ? QuadDim : 0) + (g % QuadGroups) * GroupRows;
    localparam int unsigned Col0 = (Half == 1) ? QuadDim : 0;
    localparam int unsigned Entry = Row0 + Col0 - ((Quad == 0) ? 0 : QuadDim);
    localparam int unsigned WindowLo = Entry + EdgeStages - 1;
    localparam int unsigned WindowHi = Entry + GroupRows + QuadDim + EdgeStages + CellStages - 4;

    logic [GroupRows-1:0][RowParts-1:0] shift_q;
    logic [GroupRows-1:0][RowParts-1:0] slot_q;

    // a k-step entering the quadrant needs this group's clock in a window of later cycles
    assign group_active[g] = |valid_seen[Quad][WindowHi:WindowLo];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) group_active_q[g] <= 1'b0;
      else group_active_q[g] <= group_active[g];
    end

    // Every synchronizer of the quadrant releases two cycles after rst_n and quad_rst_n are both
    // high, so a k-step may enter the quadrant from the cycle after that. mar_pwr reports the
    // quadrant on only two cycles after it raises quad_rst_n.
    //
    // The reset also passes around each synchronizer. In simulation a reset that is low from
    // time zero clears the synchronizer only at its first clock edge, and the cells would
    // otherwise start out of reset with random state until then.
    logic group_sync_n;
    logic group_reset_n;

    (* keep_hierarchy *)
    mar_reset_sync u_reset_sync (
        .clk       (clk),
        .rst_n     (quad_reset_n[Quad]),
        .rst_sync_n(group_sync_n)
    );

    assign group_reset_n = group_sync_n && quad_reset_n[Quad];

    for (genvar r = 0; r < GroupRows; r++) begin : g_row
      logic row_sync_n;

      // the select loads a cell pin with 2.5 fF, so one register serves half a row
      for (genvar p = 0; p < RowParts; p++) begin : g_part
        (* keep *)
        always_ff @(posedge quad_clk[Quad] or negedge group_reset_n) begin
          if (!group_reset_n) begin
            shift_q[r][p] <= 1'b0;
            slot_q[r][p]  <= 1'b0;
          end else begin
            shift_q[r][p] <= group_shift_q[g];
            slot_q[r][p]  <= group_slot_q[g];
          end
        end

        assign row_drain_shift[Row0+r][Half*RowParts+p] = shift_q[r][p];
        assign row_drain_slot[Row0+r][Half*RowParts+p]  = slot_q[r][p];
      end

      (* keep_hierarchy *)
      mar_reset_sync u_cell_reset_sync (
          .clk       (clk),
          .rst_n     (quad_reset_n[Quad]),
          .rst_sync_n(row_sync_n)
      );

      assign row_reset_n[Row0+r][Half] = row_sync_n && quad_reset_n[Quad];
    end

    mar_clock_gate u_clock_gate (
        .clk    (clk),
        .en     ((quad_clk_en[Quad] && (group_active_q[g] || (|shift_q))) || gate_reset_q),
        .test_en(1'b0),
        .gclk   (group_clk[g])
    );
  end

  // cells
  a_lane_t                  a_in    [Dim][Dim];
  a_lane_t                  a_out   [Dim][Dim];
  mar_operand_t             b_in    [Dim][Dim];
  mar_operand_t             b_out   [Dim][Dim];
  logic         [ACC_W-1:0] sum_in  [Dim][Dim];
  logic         [ACC_W-1:0] sum_out [Dim][Dim];
  drain_row_t               top_row;

  for (genvar i = 0; i < Dim; i++) begin : g_row
    for (genvar j = 0; j < Dim; j++) begin : g_col
      localparam int unsigned Quad = ((i >= QuadDim) ? 2 : 0) + ((j >= QuadDim) ? 1 : 0);
      localparam int unsigned Group = Quad * QuadGroups + (i % QuadDim) / GroupRows;
      localparam int unsigned Half = Quad % QuadCols;
      localparam int unsigned Part = Half * RowParts + (j % QuadDim) / PartCells;

      // an isolated quadrant drives zeros across its boundary
      if (j == 0) begin : g_a_edge
        assign a_in[i][j] = edge_a[i];
      end else if (j == QuadDim) begin : g_a_iso
        a_lane_t crossing;

        // A k-step enters the right quadrants only together with the B k-step of their first
        // column, so the wave of a quarter-shape tile stops here. Cells there would otherwise
        // take part of it while a drain clocks them, and capture into a drain register later.
        always_comb begin
          crossing = a_out[i][j-1];
          if (!valid_seen[1][i+1]) begin
            crossing.valid = 1'b0;
            crossing.first = 1'b0;
            crossing.last  = 1'b0;
          end
        end

        assign a_in[i][j] = quad_iso[Quad-1] ? '0 : crossing;
      end else begin : g_a_chain
        assign a_in[i][j] = a_out[i][j-1];
      end

      if (i == 0) begin : g_b_edge
        assign b_in[i][j] = edge_b[j];
      end else if (i == QuadDim) begin : g_b_iso
        assign b_in[i][j] = quad_iso[Quad-2] ? '0 : b_out[i-1][j];
      end else begin : g_b_chain
        assign b_in[i][j] = b_out[i-1][j];
      end

      if (i == Dim - 1) begin : g_sum_end
        assign sum_in[i][j] = '0;
      end else if (i == QuadDim - 1) begin : g_sum_iso
        assign sum_in[i][j] = quad_iso[Quad+2] ? '0 : sum_out[i+1][j];
      end else begin : g_sum_chain
        assign sum_in[i][j] = sum_out[i+1][j];
      end

      if (i == 0) begin : g_top
        assign top_row[j] = quad_iso[Quad] ? '0 : sum_out[i][j];
      end

      mar_cell u_cell (
          .clk        (group_clk[Group]),
          .rst_n      (row_reset_n[i][Half]),
          .a_in       (a_in[i][j].opd),
          .a_in_valid (a_in[i][j].valid),
          .a_in_first (a_in[i][j].first),
          .a_in_last  (a_in[i][j].last),
          .a_in_acc   (a_in[i][j].acc),
          .a_in_slot  (a_in[i][j].slot),
          .a_in_mode  (a_in[i][j].mode),
          .b_in       (b_in[i][j]),
          .a_out      (a_out[i][j].opd),
          .a_out_valid(a_out[i][j].valid),
          .a_out_first(a_out[i][j].first),
          .a_out_last (a_out[i][j].last),
          .a_out_acc  (a_out[i][j].acc),
          .a_out_slot (a_out[i][j].slot),
          .a_out_mode (a_out[i][j].mode),
          .b_out      (b_out[i][j]),
          .drain_shift(row_drain_shift[i][Part]),
          .drain_slot (row_drain_slot[i][Part]),
          .drain_in   (sum_in[i][j]),
          .drain_out  (sum_out[i][j])
      );
    end
  end

  // drain buffer at the top edge
  logic                            push_ready;
  logic [$clog2(DrainDepth+1)-1:0] fifo_count;
  logic [                RowW-1:0] out_row_q;

  mar_fifo #(
      .data_t(drain_row_t),
      .DEPTH (DrainDepth)
  ) u_drain_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_q),
      .push_ready(push_ready),
      .push_data (top_row),
      .pop_valid (drain_valid),
      .pop_ready (drain_ready),
      .pop_data  (drain_data),
      .count     (fifo_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_row_q <= '0;
    else if (drain_pop) out_row_q <= out_row_q + 1'b1;
  end

  assign drain_row  = TILE_CNT_W'(out_row_q);
  assign drain_last = (out_row_q == RowW'(Dim - 1));

  // activity
  for (genvar q = 0; q < QUADS; q++) begin : g_busy
    logic [QuadGroups-1:0] active;
    logic [QuadGroups-1:0] active_q;

    assign active = group_active[q*QuadGroups+:QuadGroups];
    assign active_q = group_active_q[q*QuadGroups+:QuadGroups];
    assign quad_busy[q] = open_q[q] || (|held_q[q]) || tail_l1_q[q] || tail_l2_q[q] || (|active)
        || (|active_q);
  end

  assign busy = (|quad_busy) || push_q || drain_valid;

`ifndef SYNTHESIS
  logic [QUADS-1:0]            corner_last;
  logic [QUADS-1:0]            corner_slot;
  logic [QUADS-1:0][Slots-1:0] corner_seen_q;
  logic [QUADS-1:0][Slots-1:0] corner_ready;

  // the last k-step leaving the bottom right cell of each quadrant
  for (genvar q = 0; q < QUADS; q++) begin : g_corner
    localparam int unsigned Row = (q >= 2) ? Dim - 1 : QuadDim - 1;
    localparam int unsigned Col = (q % 2 == 1) ? Dim - 1 : QuadDim - 1;

    assign corner_last[q] = a_out[Row][Col].valid && a_out[Row][Col].last;
    assign corner_slot[q] = a_out[Row][Col].slot;

    for (genvar x = 0; x < Slots; x++) begin : g_slot
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) corner_seen_q[q][x] <= 1'b0;
        else if (corner_last[q] && corner_slot[q] == 1'(x)) corner_seen_q[q][x] <= 1'b1;
        else if (drain_end && drain_ptr_q == 1'(x)) corner_seen_q[q][x] <= 1'b0;
      end

      assign corner_ready[q][x] = !held_q[q][x] || corner_seen_q[q][x]
          || (corner_last[q] && corner_slot[q] == 1'(x));
    end
  end

  // edge skew
  logic      [Dim-2:0] a_valid_q;
  logic      [Dim-2:0] a_first_q;
  logic      [Dim-2:0] a_last_q;
  mar_mode_e           a_mode_q  [Dim-1];
  logic      [Dim-2:0] b_valid_q;

  always_ff @(posedge clk) begin
    a_valid_q <= a_valid[Dim-2:0];
    a_first_q <= a_first[Dim-2:0];
    a_last_q  <= a_last[Dim-2:0];
    for (int i = 0; i < Dim - 1; i++) a_mode_q[i] <= a_mode[i];
    b_valid_q <= b_valid[Dim-2:0];
  end

  for (genvar i = 1; i < Dim; i++) begin : g_skew
    logic a_follows;
    logic b_follows;
    logic tags_follow;

    assign a_follows = a_valid[i] == a_valid_q[i-1];
    assign b_follows = b_valid[i] == b_valid_q[i-1];
    assign tags_follow = !a_valid[i] || (a_first[i] == a_first_q[i-1] && a_last[i] == a_last_q[i-1]
        && a_mode[i] == a_mode_q[i-1]);

    // the lower rows and right columns may stay idle in half and quarter shape
    if (i == QuadDim) begin : g_half
      assert property (@(posedge clk) disable iff (!rst_n)
          (a_follows || !a_valid[i]) && (b_follows || !b_valid[i]) && tags_follow);
    end else begin : g_inner
      assert property (@(posedge clk) disable iff (!rst_n) a_follows && b_follows && tags_follow);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) a_valid[0] == b_valid[0]);

  // tiles and drain registers
  logic fp_last_l1_q;
  logic fp_last_l2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fp_last_l1_q <= 1'b0;
      fp_last_l2_q <= 1'b0;
    end else begin
      fp_last_l1_q <= step_last && a_mode[0] == MODE_FP8;
      fp_last_l2_q <= fp_last_l1_q;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      step_last |-> slot_state_q[quad_slot[0]] == SLOT_FREE);
  assert property (@(posedge clk) disable iff (!rst_n)
      fp_last_l1_q || fp_last_l2_q |-> !a_valid[0]);
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_issue && shift_count_q == '0 |-> corner_ready[0][drain_ptr_q]
      && corner_ready[1][drain_ptr_q] && corner_ready[2][drain_ptr_q]
      && corner_ready[3][drain_ptr_q]);

  // drain handshake and buffer
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_valid && !drain_ready |=> drain_valid && $stable(
      drain_data
  ) && $stable(
      drain_row
  ) && $stable(
      drain_last
  ));
  assert property (@(posedge clk) disable iff (!rst_n) push_q |-> push_ready);
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(credit_q) + 32'(fifo_count) + 32'(group_shift_q[0]) + 32'(push_q) == DrainDepth);

  // drain controls reach every row of a clocked group two cycles after issue
  for (genvar g = 0; g < Groups; g++) begin : g_copy_check
    localparam int unsigned Quad = g / QuadGroups;

    logic clocked_q;
    logic shift_q;
    logic slot_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        clocked_q <= 1'b0;
        shift_q   <= 1'b0;
        slot_q    <= 1'b0;
      end else begin
        clocked_q <= quad_clk_en[Quad] && g_group[g].group_reset_n;
        shift_q   <= group_shift_q[g];
        slot_q    <= group_slot_q[g];
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n)
        clocked_q |-> g_group[g].shift_q == {(GroupRows * RowParts) {shift_q}}
        && g_group[g].slot_q == {(GroupRows * RowParts) {slot_q}});
  end

  // quadrants
  for (genvar q = 0; q < QUADS; q++) begin : g_quad_check
    assert property (@(posedge clk) disable iff (!rst_n)
        quad_busy[q] |-> quad_clk_en[q] && quad_rst_n[q] && !quad_iso[q]);
  end
`endif

endmodule
