// Pending events as a binary heap on time, ties in the order they were scheduled
class cs_loop_calendar;

  cs_loop_event heap[$];
  longint unsigned scheduled;

  function new();
    scheduled = 0;
  endfunction

  static function bit earlier(cs_loop_event a, cs_loop_event b);
    return a.t_ns < b.t_ns || (a.t_ns == b.t_ns && a.order < b.order);
  endfunction

  function void swap(int i, int j);
    cs_loop_event held = heap[i];
    heap[i] = heap[j];
    heap[j] = held;
  endfunction

  function void schedule(cs_loop_event ev);
    int i;
    ev.order = scheduled++;
    heap.push_back(ev);
    i = heap.size() - 1;
    while (i > 0 && earlier(heap[i], heap[(i-1)/2])) begin
      swap(i, (i - 1) / 2);
      i = (i - 1) / 2;
    end
  endfunction

  function cs_loop_event peek();
    return heap.size() > 0 ? heap[0] : null;
  endfunction

  function cs_loop_event pop();
    cs_loop_event first;
    int i;
    if (heap.size() == 0) return null;
    first = heap[0];
    heap[0] = heap[heap.size()-1];
    void'(heap.pop_back());
    i = 0;
    forever begin
      int least = i;
      int left = 2 * i + 1;
      int right = 2 * i + 2;
      if (left < heap.size() && earlier(heap[left], heap[least])) least = left;
      if (right < heap.size() && earlier(heap[right], heap[least])) least = right;
      if (least == i) break;
      swap(i, least);
      i = least;
    end
    return first;
  endfunction

  function int unsigned size();
    return heap.size();
  endfunction

endclass
