// Accumulator store, four phase banks of S and C
//
// Every phase bank keeps one RAM per element group for S and one for C, each
// 128 slots x 512 bits, so 32 RAMs in all. Each value has an update read, a
// fold read and a write port, each carrying one element group a cycle. The
// update and fold reads of one cycle always name different groups, so every
// RAM sees at most one read and one write a cycle.
module ina_acc_store
  import ina_pkg::*;
#(
    parameter int unsigned ELEMENT_LANES = GROUP_ELEMS,
    localparam int unsigned DATA_W = ELEMENT_LANES * FP_W
) (
    input  logic                               clk,
    input  logic                               rst_n,
    // Sum banks
    input  logic [ NUM_PHASES-1:0]             dp_acc_sum_update_rd_en,
    input  logic [     SLOT_W-1:0]             dp_acc_sum_update_rd_slot,
    input  logic [GROUP_IDX_W-1:0]             dp_acc_sum_update_rd_group,
    output logic [ NUM_PHASES-1:0][DATA_W-1:0] acc_dp_sum_update_rd_data,
    input  logic [ NUM_PHASES-1:0]             dp_acc_sum_fold_rd_en,
    input  logic [     SLOT_W-1:0]             dp_acc_sum_fold_rd_slot,
    input  logic [GROUP_IDX_W-1:0]             dp_acc_sum_fold_rd_group,
    output logic [ NUM_PHASES-1:0][DATA_W-1:0] acc_dp_sum_fold_rd_data,
    input  logic [ NUM_PHASES-1:0]             dp_acc_sum_wr_en,
    input  logic [     SLOT_W-1:0]             dp_acc_sum_wr_slot,
    input  logic [GROUP_IDX_W-1:0]             dp_acc_sum_wr_group,
    input  logic [ NUM_PHASES-1:0][DATA_W-1:0] dp_acc_sum_wr_data,
    // Compensation banks
    input  logic [ NUM_PHASES-1:0]             dp_acc_comp_update_rd_en,
    input  logic [     SLOT_W-1:0]             dp_acc_comp_update_rd_slot,
    input  logic [GROUP_IDX_W-1:0]             dp_acc_comp_update_rd_group,
    output logic [ NUM_PHASES-1:0][DATA_W-1:0] acc_dp_comp_update_rd_data,
    input  logic [ NUM_PHASES-1:0]             dp_acc_comp_fold_rd_en,
    input  logic [     SLOT_W-1:0]             dp_acc_comp_fold_rd_slot,
    input  logic [GROUP_IDX_W-1:0]             dp_acc_comp_fold_rd_group,
    output logic [ NUM_PHASES-1:0][DATA_W-1:0] acc_dp_comp_fold_rd_data,
    input  logic [ NUM_PHASES-1:0]             dp_acc_comp_wr_en,
    input  logic [     SLOT_W-1:0]             dp_acc_comp_wr_slot,
    input  logic [GROUP_IDX_W-1:0]             dp_acc_comp_wr_group,
    input  logic [ NUM_PHASES-1:0][DATA_W-1:0] dp_acc_comp_wr_data
);

  localparam int unsigned NUM_VALUES = 2;
  localparam int unsigned VALUE_SUM = 0;
  localparam int unsigned VALUE_COMP = 1;

  logic [NUM_VALUES-1:0][ NUM_PHASES-1:0]                             update_rd_en;
  logic [NUM_VALUES-1:0][     SLOT_W-1:0]                             update_rd_slot;
  logic [NUM_VALUES-1:0][GROUP_IDX_W-1:0]                             update_rd_group;
  logic [NUM_VALUES-1:0][ NUM_PHASES-1:0]                             fold_rd_en;
  logic [NUM_VALUES-1:0][     SLOT_W-1:0]                             fold_rd_slot;
  logic [NUM_VALUES-1:0][GROUP_IDX_W-1:0]                             fold_rd_group;
  logic [NUM_VALUES-1:0][ NUM_PHASES-1:0]                             wr_en;
  logic [NUM_VALUES-1:0][     SLOT_W-1:0]                             wr_slot;
  logic [NUM_VALUES-1:0][GROUP_IDX_W-1:0]                             wr_group;
  logic [NUM_VALUES-1:0][ NUM_PHASES-1:0][    DATA_W-1:0]             wr_data;
  logic [NUM_VALUES-1:0][GROUP_IDX_W-1:0]                             update_group_q;
  logic [NUM_VALUES-1:0][GROUP_IDX_W-1:0]                             fold_group_q;
  logic [NUM_VALUES-1:0][ NUM_PHASES-1:0][NUM_GROUPS-1:0][DATA_W-1:0] ram_rd_data;
  logic [NUM_VALUES-1:0][ NUM_PHASES-1:0][    DATA_W-1:0]             update_rd_data;
  logic [NUM_VALUES-1:0][ NUM_PHASES-1:0][    DATA_W-1:0]             fold_rd_data;

  // Both values side by side
  assign update_rd_en[VALUE_SUM]     = dp_acc_sum_update_rd_en;
  assign update_rd_slot[VALUE_SUM]   = dp_acc_sum_update_rd_slot;
  assign update_rd_group[VALUE_SUM]  = dp_acc_sum_update_rd_group;
  assign fold_rd_en[VALUE_SUM]       = dp_acc_sum_fold_rd_en;
  assign fold_rd_slot[VALUE_SUM]     = dp_acc_sum_fold_rd_slot;
  assign fold_rd_group[VALUE_SUM]    = dp_acc_sum_fold_rd_group;
  assign wr_en[VALUE_SUM]            = dp_acc_sum_wr_en;
  assign wr_slot[VALUE_SUM]          = dp_acc_sum_wr_slot;
  assign wr_group[VALUE_SUM]         = dp_acc_sum_wr_group;
  assign wr_data[VALUE_SUM]          = dp_acc_sum_wr_data;

  assign update_rd_en[VALUE_COMP]    = dp_acc_comp_update_rd_en;
  assign update_rd_slot[VALUE_COMP]  = dp_acc_comp_update_rd_slot;
  assign update_rd_group[VALUE_COMP] = dp_acc_comp_update_rd_group;
  assign fold_rd_en[VALUE_COMP]      = dp_acc_comp_fold_rd_en;
  assign fold_rd_slot[VALUE_COMP]    = dp_acc_comp_fold_rd_slot;
  assign fold_rd_group[VALUE_COMP]   = dp_acc_comp_fold_rd_group;
  assign wr_en[VALUE_COMP]           = dp_acc_comp_wr_en;
  assign wr_slot[VALUE_COMP]         = dp_acc_comp_wr_slot;
  assign wr_group[VALUE_COMP]        = dp_acc_comp_wr_group;
  assign wr_data[VALUE_COMP]         = dp_acc_comp_wr_data;

  assign acc_dp_sum_update_rd_data   = update_rd_data[VALUE_SUM];
  assign acc_dp_sum_fold_rd_data     = fold_rd_data[VALUE_SUM];
  assign acc_dp_comp_update_rd_data  = update_rd_data[VALUE_COMP];
  assign acc_dp_comp_fold_rd_data    = fold_rd_data[VALUE_COMP];

  for (genvar value = 0; value < NUM_VALUES; value++) begin : g_value

    // Group of each read, for the data in the next cycle
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        update_group_q[value] <= '0;
        fold_group_q[value]   <= '0;
      end else begin
        if (|update_rd_en[value]) begin
          update_group_q[value] <= update_rd_group[value];
        end
        if (|fold_rd_en[value]) begin
          fold_group_q[value] <= fold_rd_group[value];
        end
      end
    end

    for (genvar phase = 0; phase < NUM_PHASES; phase++) begin : g_phase

      assign update_rd_data[value][phase] = ram_rd_data[value][phase][update_group_q[value]];
      assign fold_rd_data[value][phase]   = ram_rd_data[value][phase][fold_group_q[value]];

      for (genvar group = 0; group < NUM_GROUPS; group++) begin : g_group
        logic update_hit;
        logic fold_hit;

        assign update_hit = update_rd_en[value][phase]
            && update_rd_group[value] == GROUP_IDX_W'(group);
        assign fold_hit = fold_rd_en[value][phase] && fold_rd_group[value] == GROUP_IDX_W'(group);

        ina_ram_1r1w #(
            .WIDTH(DATA_W),
            .DEPTH(NUM_SLOTS)
        ) u_ram (
            .clk    (clk),
            .wr_en  (wr_en[value][phase] && wr_group[value] == GROUP_IDX_W'(group)),
            .wr_addr(wr_slot[value]),
            .wr_data(wr_data[value][phase]),
            .rd_en  (update_hit || fold_hit),
            .rd_addr(update_hit ? update_rd_slot[value] : fold_rd_slot[value]),
            .rd_data(ram_rd_data[value][phase][group])
        );
      end

    end

  end

endmodule
