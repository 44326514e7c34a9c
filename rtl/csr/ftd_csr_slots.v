// Slot control and accounting

module ftd_csr_slots (
    clk,
    rst_n,
    write_en,
    write_addr,
    write_data,
    ctrl_quiesce,
    ftd_in_flushing,
    ftd_sync_idle,
    ftd_sync_desc_valid,
    ftd_sync_desc_slot,
    ftd_out_frame_left,
    ftd_out_frame_slot,
    ftd_ring_drop_valid,
    ftd_ring_drop_slot,
    apply_success,
    slot_enabled,
    slot_disabled,
    region_changed,
    shadow_same,
    table_named,
    table_addr_taken,
    table_data_taken,
    table_commit_taken,
    table_store_hit,
    slot_source,
    slot_select,
    quiesce_request,
    quiesced,
    valid,
    ready,
    table_loaded,
    accept,
    live
);

  `include "ftd_regs.vh"

  localparam integer SLOTS = FTD_SLOTS;
  localparam integer IN_FLIGHT_W = 7;

  input wire clk;
  input wire rst_n;
  input wire write_en;
  input wire [FTD_CSR_ADDR_W-1:0] write_addr;
  input wire [FTD_CSR_DATA_W-1:0] write_data;
  input wire ctrl_quiesce;
  input wire ftd_in_flushing;
  input wire ftd_sync_idle;
  input wire ftd_sync_desc_valid;
  input wire ftd_sync_desc_slot;
  input wire ftd_out_frame_left;
  input wire ftd_out_frame_slot;
  input wire ftd_ring_drop_valid;
  input wire ftd_ring_drop_slot;
  input wire [SLOTS-1:0] apply_success;
  input wire [SLOTS-1:0] slot_enabled;
  input wire [SLOTS-1:0] slot_disabled;
  input wire [SLOTS-1:0] region_changed;
  input wire shadow_same;
  input wire table_named;
  input wire table_addr_taken;
  input wire table_data_taken;
  input wire table_commit_taken;
  input wire [SLOTS-1:0] table_store_hit;
  output reg slot_source;
  output reg slot_select;
  output reg [SLOTS-1:0] quiesce_request;
  output wire [SLOTS-1:0] quiesced;
  output wire [SLOTS-1:0] valid;
  output wire [SLOTS-1:0] ready;
  output wire [SLOTS-1:0] table_loaded;
  output wire [SLOTS-1:0] accept;
  output wire [SLOTS-1:0] live;

  // Slot control register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_source <= 1'b0;
      slot_select <= 1'b0;
      quiesce_request <= {SLOTS{1'b0}};
    end else if (write_en && (write_addr == FTD_REG_SLOT_CTRL)) begin
      slot_source <= write_data[FTD_SLOT_CTRL_SOURCE];
      slot_select <= write_data[FTD_SLOT_CTRL_SELECT];
      quiesce_request <= write_data[FTD_SLOT_CTRL_QUIESCE_LSB+:SLOTS];
    end
  end

  // Table loads that name this slot, or a slot with the same shadow region
  wire [SLOTS-1:0] named;
  wire [SLOTS-1:0] moved;

  // The counts are read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SLOTS*IN_FLIGHT_W-1:0] in_flight_all;
  /* verilator lint_on UNUSEDSIGNAL */

  assign named[0] = !table_named || shadow_same;
  assign named[1] = table_named || shadow_same;

  // A region move counts for both slots while they share one shadow region
  assign moved[0] = region_changed[0] || (region_changed[1] && shadow_same);
  assign moved[1] = region_changed[1] || (region_changed[0] && shadow_same);

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      reg [IN_FLIGHT_W-1:0] in_flight;
      reg accept_prev;
      reg empty_prev;
      reg empty_settled;
      reg load_fresh;
      reg valid_bit;
      reg ready_bit;
      reg loaded_bit;
      wire arrived;
      wire left;
      wire dropped;
      wire empty;
      wire moved_here;

      // Count accepted frames until their record leaves or the ring drops them
      assign arrived = ftd_sync_desc_valid && (ftd_sync_desc_slot == slot);
      assign left = ftd_out_frame_left && (ftd_out_frame_slot == slot);
      assign dropped = ftd_ring_drop_valid && (ftd_ring_drop_slot == slot);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          in_flight <= {IN_FLIGHT_W{1'b0}};
        end else begin
          in_flight <= in_flight + {{(IN_FLIGHT_W - 1) {1'b0}}, arrived} -
              {{(IN_FLIGHT_W - 1) {1'b0}}, left} - {{(IN_FLIGHT_W - 1) {1'b0}}, dropped};
        end
      end

      // Wait for a decision that was judged with acceptance on
      // The descriptor of an accepted decision arrives a cycle after the
      // accept it saw, so one more cycle of acceptance counts as in flight.
      assign empty = (in_flight == {IN_FLIGHT_W{1'b0}}) && (ftd_sync_idle || !(accept[slot] || accept_prev));

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          accept_prev <= 1'b0;
          empty_prev <= 1'b1;
          empty_settled <= 1'b1;
        end else begin
          accept_prev <= accept[slot];
          empty_prev <= empty;
          empty_settled <= empty && empty_prev;
        end
      end

      assign quiesced[slot] = (ctrl_quiesce || quiesce_request[slot]) && empty_settled && !ftd_in_flushing;
      assign accept[slot] = ready[slot] && !ctrl_quiesce && !quiesce_request[slot];
      assign live[slot] = valid[slot] && !quiesced[slot];

      // Valid and ready
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_bit <= 1'b0;
          ready_bit <= 1'b0;
        end else begin
          if (slot_enabled[slot]) begin
            valid_bit <= 1'b1;
            ready_bit <= 1'b1;
          end else if (slot_disabled[slot]) begin
            valid_bit <= 1'b0;
            ready_bit <= 1'b0;
          end else if ((table_data_taken || table_commit_taken) && table_store_hit[slot]) begin
            ready_bit <= 1'b0;
          end
        end
      end

      assign in_flight_all[slot*IN_FLIGHT_W+:IN_FLIGHT_W] = in_flight;
      assign valid[slot] = valid_bit;
      assign ready[slot] = ready_bit;
      assign table_loaded[slot] = loaded_bit;

      // Table loaded
      // A region move right after a load is the one-slot order of loading
      // the table before the profile, so it keeps the flag until the apply.
      assign moved_here = moved[slot] && !load_fresh;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          loaded_bit <= 1'b0;
          load_fresh <= 1'b0;
        end else begin
          if (table_commit_taken && named[slot]) begin
            loaded_bit <= 1'b1;
          end else if (((table_addr_taken || table_data_taken) && named[slot]) || moved_here) begin
            loaded_bit <= 1'b0;
          end

          if (table_commit_taken && (table_named == slot)) begin
            load_fresh <= 1'b1;
          end else if (apply_success[slot]) begin
            load_fresh <= 1'b0;
          end
        end
      end
    end
  endgenerate

endmodule
