// Writes one generated program: +profile=NAME +seed=N +out=FILE.S
module mln_gen_top;
  import mln_gen_pkg::*;

  initial begin
    string profile_text;
    string out_path;
    int unsigned seed;
    profile_e profile;
    mln_gen_program program_gen;
    int file;

    if (!$value$plusargs("profile=%s", profile_text)) profile_text = "mix";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("out=%s", out_path)) begin
      out_path = $sformatf("%s_%0d.S", profile_text, seed);
    end
    if (!parse_profile(profile_text, profile)) begin
      $fatal(1, "unknown profile %s (alu, mem, branch, amo, vm, priv, mix, defer, serial or fp)", profile_text);
    end

    program_gen = new(profile, seed);
    if (!program_gen.build()) $fatal(1, "knobs of profile %s could not be solved", profile_text);

    file = $fopen(out_path, "w");
    if (file == 0) $fatal(1, "cannot write %s", out_path);
    program_gen.write(file);
    $fclose(file);
    $finish;
  end
endmodule
