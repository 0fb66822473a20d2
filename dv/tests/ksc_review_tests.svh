// Design-review and isolation tests

// Build a review test by name, or return null
function automatic ksc_test review_test(string name, ksc_env env);
  return null;
endfunction
