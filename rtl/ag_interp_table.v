// Cubic Lagrange coefficients per phase, written by rtl/gen/ag_interp_table.py.
module ag_interp_table (
    interp_phase,
    interp_coef
);

  `include "ag_defs.vh"

  input wire [AG_INTERP_PHASE_W-1:0] interp_phase;
  output reg [AG_INTERP_TABLE_W-1:0] interp_coef;  // -h3, h2, h1, -h0 from the top

  always @(*) begin
    case (interp_phase)
      6'd0: interp_coef = {5'd0, 8'd2, 8'd255, 5'd1};
      6'd1: interp_coef = {5'd1, 8'd6, 8'd253, 5'd2};
      6'd2: interp_coef = {5'd2, 8'd10, 8'd251, 5'd3};
      6'd3: interp_coef = {5'd2, 8'd14, 8'd248, 5'd4};
      6'd4: interp_coef = {5'd3, 8'd19, 8'd245, 5'd5};
      6'd5: interp_coef = {5'd4, 8'd23, 8'd243, 5'd6};
      6'd6: interp_coef = {5'd4, 8'd27, 8'd240, 5'd7};
      6'd7: interp_coef = {5'd5, 8'd32, 8'd237, 5'd8};
      6'd8: interp_coef = {5'd6, 8'd36, 8'd235, 5'd9};
      6'd9: interp_coef = {5'd6, 8'd40, 8'd232, 5'd10};
      6'd10: interp_coef = {5'd7, 8'd45, 8'd229, 5'd11};
      6'd11: interp_coef = {5'd7, 8'd49, 8'd225, 5'd11};
      6'd12: interp_coef = {5'd8, 8'd54, 8'd222, 5'd12};
      6'd13: interp_coef = {5'd9, 8'd58, 8'd220, 5'd13};
      6'd14: interp_coef = {5'd9, 8'd63, 8'd215, 5'd13};
      6'd15: interp_coef = {5'd10, 8'd68, 8'd212, 5'd14};
      6'd16: interp_coef = {5'd10, 8'd72, 8'd208, 5'd14};
      6'd17: interp_coef = {5'd11, 8'd77, 8'd205, 5'd15};
      6'd18: interp_coef = {5'd11, 8'd82, 8'd200, 5'd15};
      6'd19: interp_coef = {5'd12, 8'd86, 8'd197, 5'd15};
      6'd20: interp_coef = {5'd12, 8'd91, 8'd193, 5'd16};
      6'd21: interp_coef = {5'd13, 8'd96, 8'd189, 5'd16};
      6'd22: interp_coef = {5'd13, 8'd100, 8'd185, 5'd16};
      6'd23: interp_coef = {5'd14, 8'd105, 8'd181, 5'd16};
      6'd24: interp_coef = {5'd14, 8'd110, 8'd176, 5'd16};
      6'd25: interp_coef = {5'd14, 8'd114, 8'd172, 5'd16};
      6'd26: interp_coef = {5'd15, 8'd119, 8'd168, 5'd16};
      6'd27: interp_coef = {5'd15, 8'd123, 8'd164, 5'd16};
      6'd28: interp_coef = {5'd15, 8'd128, 8'd159, 5'd16};
      6'd29: interp_coef = {5'd15, 8'd133, 8'd154, 5'd16};
      6'd30: interp_coef = {5'd16, 8'd137, 8'd151, 5'd16};
      6'd31: interp_coef = {5'd16, 8'd142, 8'd146, 5'd16};
      6'd32: interp_coef = {5'd16, 8'd146, 8'd142, 5'd16};
      6'd33: interp_coef = {5'd16, 8'd151, 8'd137, 5'd16};
      6'd34: interp_coef = {5'd16, 8'd154, 8'd133, 5'd15};
      6'd35: interp_coef = {5'd16, 8'd159, 8'd128, 5'd15};
      6'd36: interp_coef = {5'd16, 8'd164, 8'd123, 5'd15};
      6'd37: interp_coef = {5'd16, 8'd168, 8'd119, 5'd15};
      6'd38: interp_coef = {5'd16, 8'd172, 8'd114, 5'd14};
      6'd39: interp_coef = {5'd16, 8'd176, 8'd110, 5'd14};
      6'd40: interp_coef = {5'd16, 8'd181, 8'd105, 5'd14};
      6'd41: interp_coef = {5'd16, 8'd185, 8'd100, 5'd13};
      6'd42: interp_coef = {5'd16, 8'd189, 8'd96, 5'd13};
      6'd43: interp_coef = {5'd16, 8'd193, 8'd91, 5'd12};
      6'd44: interp_coef = {5'd15, 8'd197, 8'd86, 5'd12};
      6'd45: interp_coef = {5'd15, 8'd200, 8'd82, 5'd11};
      6'd46: interp_coef = {5'd15, 8'd205, 8'd77, 5'd11};
      6'd47: interp_coef = {5'd14, 8'd208, 8'd72, 5'd10};
      6'd48: interp_coef = {5'd14, 8'd212, 8'd68, 5'd10};
      6'd49: interp_coef = {5'd13, 8'd215, 8'd63, 5'd9};
      6'd50: interp_coef = {5'd13, 8'd220, 8'd58, 5'd9};
      6'd51: interp_coef = {5'd12, 8'd222, 8'd54, 5'd8};
      6'd52: interp_coef = {5'd11, 8'd225, 8'd49, 5'd7};
      6'd53: interp_coef = {5'd11, 8'd229, 8'd45, 5'd7};
      6'd54: interp_coef = {5'd10, 8'd232, 8'd40, 5'd6};
      6'd55: interp_coef = {5'd9, 8'd235, 8'd36, 5'd6};
      6'd56: interp_coef = {5'd8, 8'd237, 8'd32, 5'd5};
      6'd57: interp_coef = {5'd7, 8'd240, 8'd27, 5'd4};
      6'd58: interp_coef = {5'd6, 8'd243, 8'd23, 5'd4};
      6'd59: interp_coef = {5'd5, 8'd245, 8'd19, 5'd3};
      6'd60: interp_coef = {5'd4, 8'd248, 8'd14, 5'd2};
      6'd61: interp_coef = {5'd3, 8'd251, 8'd10, 5'd2};
      6'd62: interp_coef = {5'd2, 8'd253, 8'd6, 5'd1};
      6'd63: interp_coef = {5'd1, 8'd255, 8'd2, 5'd0};
      default: interp_coef = {AG_INTERP_TABLE_W{1'b0}};
    endcase
  end

endmodule
