// Derived widths
// Include inside a module or package scope where CFG is declared.

// Each includer uses only some of these widths, so unused ones are not reported.
/* verilator lint_off UNUSEDPARAM */

localparam int unsigned InstIndexWidth = kw_pkg::kw_idx_w(CFG.instruments);
localparam int unsigned FeatureIndexWidth = kw_pkg::kw_idx_w(CFG.features);
localparam int unsigned DescIndexWidth = kw_pkg::kw_idx_w(CFG.descriptors);
localparam int unsigned TypeIndexWidth = kw_pkg::kw_idx_w(CFG.types);
localparam int unsigned WordIndexWidth = kw_pkg::kw_idx_w(CFG.state_words);
localparam int unsigned TreeIndexWidth = kw_pkg::kw_idx_w(CFG.trees);
localparam int unsigned ComparatorIndexWidth = kw_pkg::kw_idx_w(CFG.comparators);
localparam int unsigned FilterIndexWidth = kw_pkg::kw_idx_w(CFG.filters);
localparam int unsigned SlotFieldLanes = 2 * CFG.field_lanes;
localparam int unsigned SlotFeatureLanes = 2 * CFG.feature_lanes;
localparam int unsigned FieldLaneIndexWidth = kw_pkg::kw_idx_w(SlotFieldLanes);
localparam int unsigned FeatureLaneIndexWidth = kw_pkg::kw_idx_w(SlotFeatureLanes);
localparam int unsigned NodesPerTree = kw_pkg::kw_nodes(CFG.depth);
localparam int unsigned LeavesPerTree = 1 << CFG.depth;
localparam int unsigned LeafIndexWidth = CFG.depth;
localparam int unsigned ComparatorCopies =
    (CFG.comparators + CFG.comparator_group - 1) / CFG.comparator_group;
localparam int unsigned InstrumentCopies =
    (CFG.instruments + CFG.instrument_group - 1) / CFG.instrument_group;
/* verilator lint_on UNUSEDPARAM */
