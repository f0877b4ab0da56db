class gq_tests_upset extends gq_tests_ctrl;
  function new(gq_env env);
    super.new(env);
  endfunction

  virtual task run(string name);
    case (name)
      default: super.run(name);
    endcase
  endtask
endclass
