// Free value at every step, for models that need a nondeterministic choice.
module fv_free (
    output logic value
);

  assign value = $anyseq;

endmodule
