module acf_ribm ();
endmodule
