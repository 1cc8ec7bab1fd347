Float64 reference layer
=======================

``dv/py/ref_layer.py`` is an independent float64 NumPy model of one pre-LN
decoder layer with its hand-written backward pass. It is the reference for
the gradients of one training step, which must fall within a normalized
error of 2^-7 of it. It shares no code with the fixed-point model or the
RTL, and it uses only NumPy.

The layer
---------

For an input ``x`` of ``T`` tokens by ``D`` features:

* ``h1 = LN1(x)``, then per head ``softmax(q k^T / sqrt(head_dim))`` with a
  causal mask (token ``i`` sees tokens ``j <= i``), and
  ``x1 = x + concat(heads) @ Wo``,
* ``h2 = LN2(x1)`` and ``y = x1 + GELU(h2 @ W1) @ W2``,
* ``loss = mean((y - target)^2)`` over the valid elements.

LayerNorm uses the biased row variance, ``eps`` (1e-5 by default) inside the
square root, and a trainable ``gamma`` and ``beta`` per norm. The weights
``Wq``, ``Wk``, ``Wv``, ``Wo``, ``W1`` and ``W2`` are stored input by output,
so a row vector is multiplied on the left. Every weight has a rank ``r`` adapter
and the layer uses ``W + A @ B`` with ``A`` of ``in x r`` and ``B`` of
``r x out``, with no extra scale. The frozen weights are passed in as float
arrays, so the caller dequantizes INT8 values with their per-tensor scale.

``LayerConfig(tokens=128, width=256)`` is the reference workload: 4 heads of
64, a feed-forward 1,024 wide and rank 16. Head count, head size,
feed-forward width and rank are parameters.

Conventions
-----------

* The target of row ``t`` is input row ``t + 1``. The last row has no next
  row, and ``last_row`` selects what happens to it: ``"exclude"`` (the
  default) leaves it out of the loss, and ``"zero"`` compares it with zero.
  The number of valid elements, which divides the loss, follows.
* The target is a constant of the loss. The input gradient therefore holds
  only the path through the layer, as the MSE gradient op of the block
  computes it.
* GELU is the tanh form, ``0.5 x (1 + tanh(sqrt(2/pi) (x + 0.044715 x^3)))``,
  by default. ``gelu="erf"`` selects the exact form. The GELU table image
  loaded into the block should be built from the same form.
* Softmax entries above the diagonal are exactly zero, so the first row has
  one valid element with weight 1.
* A row whose elements are all equal normalizes to ``xhat = 0`` exactly, so
  its LayerNorm output is ``beta``.

Outputs and comparison
----------------------

``loss_and_grads(params, x, config)`` returns the loss and a gradient for
each trainable tensor (``A`` and ``B`` of ``q``, ``k``, ``v``, ``o``, ``1``
and ``2``, and ``gamma1``, ``beta1``, ``gamma2``, ``beta2``) and for ``x``.

``normalized_error(g_hw, g_ref)`` gives ``||g_hw - g_ref||_2 / ||g_ref||_2``
for each tensor. A reference of all zeros gives 0 if the other tensor is
also all zeros and infinity otherwise. ``over_target(errors)`` lists the
tensors above 2^-7.

Checks
------

``make -C dv/py run`` runs the tests below with pytest (a venv under the
build folder supplies pytest when the system Python lacks it). Every test
uses a fixed seed.

==================================================  ==========================
test                                                checks
==================================================  ==========================
gradients against finite differences                every element of every
                                                    trainable tensor and of
                                                    ``x``, T=8, D=32, 2 heads
                                                    of 16, ff 64, rank 4, in
                                                    the tanh and erf forms
                                                    and both last-row options
the check detects a wrong gradient                  erf gradients fail the
                                                    tolerance against tanh
                                                    differences
forward against a loop implementation               loss within 1e-12
causality                                           changing rows after ``t``
                                                    leaves output rows up to
                                                    ``t`` bit-identical
first causal row, zero-variance row, last row       the conventions above
normalized error                                    the definition and its
                                                    edge cases
reference workload                                  T=128, D=256 runs and
                                                    gives finite gradients
                                                    of the right shapes
==================================================  ==========================

Central differences use a step of 1e-4, and 1e-6 for ``x`` because the
zero-variance row in the test input has ``rstd = 1/sqrt(eps)`` and curves
sharply. The normalized error of each tensor must be below 1e-7, and each
element must agree within a relative 1e-5 plus 1e-7 of the tensor's largest
element. The measured errors are about 1e-9 for the parameters and 1e-8 for
``x``. The suite runs in about 9 s.
