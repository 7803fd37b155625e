// ============================================================================
// ahs_tf_walk.vh : priority walk over match vectors
// ============================================================================
// Included inside module bodies after H, GROUP_W, GROUPS, BIT_IW and GROUP_IW
// are defined.

// The 2H-bit match vectors are walked in groups of GROUP_W bits with a
// flag per non-empty group, so the lowest set bit is found by two short
// priority encoders instead of one across all 2H bits.
function [GROUPS-1:0] group_flags;
    input [2*H-1:0] bits;
    integer group;
    begin
        for (group = 0; group < GROUPS; group = group + 1) begin
            group_flags[group] = |bits[GROUP_W*group+:GROUP_W];
        end
    end
endfunction

function [GROUPS-1:0] lowest_group;
    input [GROUPS-1:0] flags;
    reg seen;
    integer group;
    begin
        seen = 1'b0;
        for (group = 0; group < GROUPS; group = group + 1) begin
            lowest_group[group] = flags[group] && !seen;
            seen                = seen || flags[group];
        end
    end
endfunction

function [GROUP_W-1:0] lowest_bit;
    input [GROUP_W-1:0] bits;
    reg seen;
    integer position;
    begin
        seen = 1'b0;
        for (position = 0; position < GROUP_W; position = position + 1) begin
            lowest_bit[position] = bits[position] && !seen;
            seen                 = seen || bits[position];
        end
    end
endfunction

// Bits of the group selected by a one-hot flag vector
function [GROUP_W-1:0] group_bits;
    input [2*H-1:0] bits;
    input [GROUPS-1:0] select;
    integer group;
    begin
        group_bits = {GROUP_W{1'b0}};
        for (group = 0; group < GROUPS; group = group + 1) begin
            group_bits = group_bits | (bits[GROUP_W*group+:GROUP_W] & {GROUP_W{select[group]}});
        end
    end
endfunction

// The single bit of a group and a position within it
function [2*H-1:0] bit_mask;
    input [GROUPS-1:0] group_select;
    input [GROUP_W-1:0] bit_select;
    integer group;
    begin
        for (group = 0; group < GROUPS; group = group + 1) begin
            bit_mask[GROUP_W*group+:GROUP_W] = bit_select & {GROUP_W{group_select[group]}};
        end
    end
endfunction

function [GROUP_IW-1:0] encode_group;
    input [GROUPS-1:0] one_hot;
    integer bit_index;
    integer group;
    begin
        encode_group = {GROUP_IW{1'b0}};
        for (bit_index = 0; bit_index < GROUP_IW; bit_index = bit_index + 1) begin
            for (group = 0; group < GROUPS; group = group + 1) begin
                if (((group >> bit_index) & 1) == 1) begin
                    encode_group[bit_index] = encode_group[bit_index] | one_hot[group];
                end
            end
        end
    end
endfunction

function [BIT_IW-1:0] encode_bit;
    input [GROUP_W-1:0] one_hot;
    integer bit_index;
    integer position;
    begin
        encode_bit = {BIT_IW{1'b0}};
        for (bit_index = 0; bit_index < BIT_IW; bit_index = bit_index + 1) begin
            for (position = 0; position < GROUP_W; position = position + 1) begin
                if (((position >> bit_index) & 1) == 1) begin
                    encode_bit[bit_index] = encode_bit[bit_index] | one_hot[position];
                end
            end
        end
    end
endfunction
