// Fields of a FIX message held as text, with SOH taken from the includer

function automatic int find_text(string text, string pattern, int from = 0);
  for (int i = from; i + pattern.len() <= text.len(); i++) begin
    if (text.substr(i, i + pattern.len() - 1) == pattern) return i;
  end
  return -1;
endfunction

function automatic string field_value(string text, string tag);
  int start = find_text(text, {string'(SOH), tag, "="});
  int stop;
  if (start < 0) return "";
  start += tag.len() + 2;
  stop = find_text(text, string'(SOH), start);
  return text.substr(start, stop - 1);
endfunction
