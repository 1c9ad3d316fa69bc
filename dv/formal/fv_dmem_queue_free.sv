// Proof stand-in for cl_dmem_queue: the outputs are left undriven and the
// proof script makes them free inputs. The queue is proven on its own.
module cl_dmem_queue #(
    parameter type T = logic,
    parameter type K = logic,
    parameter int unsigned DEPTH = 64
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic push_valid_i,
    output logic push_ready_o,
    input  T     push_data_i,
    input  K     push_key_i,
    output logic pop_valid_o,
    input  logic pop_ready_i,
    output T     pop_data_o,
    output logic pop_alive_o,
    input  logic kill_valid_i,
    input  K     kill_key_i
);

endmodule
