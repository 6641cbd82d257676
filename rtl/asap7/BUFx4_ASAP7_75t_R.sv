// ASAP7 buffer blackbox

(* blackbox *)
module BUFx4_ASAP7_75t_R (
    input  logic A,
    output logic Y
);
endmodule
