module HB4xp67_ASAP7_75t_R (
    input  logic A,
    output logic Y
);

  assign Y = A;

endmodule
