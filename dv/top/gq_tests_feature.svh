class gq_tests_feature extends gq_tests;
  function new(gq_env env);
    super.new(env);
  endfunction

  virtual task run(string name);
    case (name)
      default: super.run(name);
    endcase
  endtask
endclass
