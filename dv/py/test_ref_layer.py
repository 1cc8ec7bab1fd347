from dataclasses import replace

import numpy as np
import pytest

from ref_layer import (
    LayerConfig,
    backward,
    causal_softmax,
    forward,
    init_params,
    loss_and_grads,
    next_vector_target,
    normalized_error,
    over_target,
    trainable_names,
)

SEED = 20240611
TOLERANCE = 1e-7  # normalized error against central differences

# The zero-variance row has rstd = 1/sqrt(eps), so the loss curves sharply
# along that row of x. The input takes a smaller step to keep the central
# difference accurate there.
STEP = {"x": 1e-6}
DEFAULT_STEP = 1e-4

SMALL = LayerConfig(tokens=8, width=32, heads=2, head_dim=16, ff_width=64, rank=4)


def small_case(config=SMALL, seed=SEED):
    rng = np.random.default_rng(seed)
    params = init_params(config, rng)
    x = rng.normal(0.0, 1.0, (config.tokens, config.width))
    x[3] = 0.75  # a zero-variance row
    target, mask = next_vector_target(x, config.last_row)
    return params, x, target, mask


def finite_difference_grads(params, x, config, target, mask, names):
    """Central differences of the loss, with the target held constant."""
    grads = {}
    for name in names:
        values = x if name == "x" else params[name]
        step = STEP.get(name, DEFAULT_STEP)
        result = np.zeros_like(values)
        for index in np.ndindex(values.shape):
            old = values[index]
            values[index] = old + step
            plus, _ = forward(params, x, config, target, mask)
            values[index] = old - step
            minus, _ = forward(params, x, config, target, mask)
            values[index] = old
            result[index] = (plus - minus) / (2.0 * step)
        grads[name] = result
    return grads


# BACKWARD AGAINST FINITE DIFFERENCES
@pytest.mark.parametrize("gelu, last_row", [("tanh", "exclude"), ("erf", "zero")])
def test_gradients_match_finite_differences(gelu, last_row):
    config = replace(SMALL, gelu=gelu, last_row=last_row)
    params, x, target, mask = small_case(config)
    names = trainable_names() + ["x"]

    _, grads = loss_and_grads(params, x, config, target, mask)
    reference = finite_difference_grads(params, x, config, target, mask, names)

    errors = normalized_error(grads, reference, names)
    assert over_target(errors, TOLERANCE) == [], errors
    for name in names:
        scale = np.abs(reference[name]).max()
        np.testing.assert_allclose(grads[name], reference[name], rtol=1e-5, atol=1e-7 * scale, err_msg=name)


def test_finite_difference_check_detects_a_wrong_gradient():
    erf_config = replace(SMALL, gelu="erf")
    params, x, target, mask = small_case()
    names = ["A1", "B1", "A2"]

    _, erf_grads = loss_and_grads(params, x, erf_config, target, mask)
    reference = finite_difference_grads(params, x, SMALL, target, mask, names)

    assert over_target(normalized_error(erf_grads, reference, names), TOLERANCE) == sorted(names)


# FORWARD AGAINST A LOOP IMPLEMENTATION
def loop_loss(params, x, config, target, mask):
    tokens, width = x.shape

    def norm(row, gamma, beta):
        mean = sum(row) / width
        var = sum((value - mean) ** 2 for value in row) / width
        return np.array([gamma[i] * (row[i] - mean) / np.sqrt(var + config.eps) + beta[i] for i in range(width)])

    def weight(name):
        result = params["W" + name].copy()
        for r in range(config.rank):
            result += np.outer(params["A" + name][:, r], params["B" + name][r, :])
        return result

    wq, wk, wv, wo, w1, w2 = (weight(name) for name in ("q", "k", "v", "o", "1", "2"))
    h1 = np.array([norm(x[t], params["gamma1"], params["beta1"]) for t in range(tokens)])
    q, k, v = h1 @ wq, h1 @ wk, h1 @ wv
    heads_out = np.zeros((tokens, config.inner))
    for head in range(config.heads):
        cols = slice(head * config.head_dim, (head + 1) * config.head_dim)
        for i in range(tokens):
            scores = [q[i, cols] @ k[j, cols] / np.sqrt(config.head_dim) for j in range(i + 1)]
            top = max(scores)
            exps = [np.exp(score - top) for score in scores]
            total = sum(exps)
            for j in range(i + 1):
                heads_out[i, cols] += exps[j] / total * v[j, cols]
    x1 = x + heads_out @ wo
    h2 = np.array([norm(x1[t], params["gamma2"], params["beta2"]) for t in range(tokens)])
    pre = h2 @ w1
    c = np.sqrt(2.0 / np.pi)
    act = 0.5 * pre * (1.0 + np.tanh(c * (pre + 0.044715 * pre**3)))
    y = x1 + act @ w2

    total = 0.0
    count = 0
    for t in range(tokens):
        if mask[t]:
            total += sum((y[t] - target[t]) ** 2)
            count += width
    return total / count


def test_forward_matches_loop_implementation():
    params, x, target, mask = small_case()
    loss, _ = forward(params, x, SMALL, target, mask)
    assert loss == pytest.approx(loop_loss(params, x, SMALL, target, mask), rel=1e-12)


# CAUSALITY AND CORNER CASES
def test_output_row_depends_only_on_earlier_inputs():
    params, x, target, mask = small_case()
    _, cache = forward(params, x, SMALL, target, mask)
    changed = x.copy()
    changed[5:] += 1.0
    _, changed_cache = forward(params, changed, SMALL, target, mask)
    np.testing.assert_array_equal(cache["y"][:5], changed_cache["y"][:5])
    assert not np.allclose(cache["y"][5:], changed_cache["y"][5:])


def test_first_causal_row_has_one_valid_element():
    rng = np.random.default_rng(SEED)
    weights = causal_softmax(rng.normal(0.0, 3.0, (2, 6, 6)))
    assert np.all(weights[:, 0, 0] == 1.0)
    assert np.all(weights[:, 0, 1:] == 0.0)
    assert np.all(np.triu(weights[0], 1) == 0.0)
    np.testing.assert_allclose(weights.sum(axis=-1), 1.0, rtol=1e-15)


def test_zero_variance_row_normalizes_to_beta():
    params, x, target, mask = small_case()
    loss, cache = forward(params, x, SMALL, target, mask)
    assert np.all(cache["xhat1"][3] == 0.0)
    np.testing.assert_array_equal(cache["h1"][3], params["beta1"])
    grads = backward(params, cache, SMALL)
    assert np.isfinite(loss)
    assert all(np.all(np.isfinite(grad)) for grad in grads.values())


def test_last_row_options():
    params, x, _, _ = small_case()
    exclude = replace(SMALL, last_row="exclude")
    zero = replace(SMALL, last_row="zero")
    loss_exclude, cache = forward(params, x, exclude)
    loss_zero, _ = forward(params, x, zero)
    tokens, width = x.shape
    last = float((cache["y"][-1] ** 2).sum())
    assert loss_zero * tokens * width == pytest.approx(loss_exclude * (tokens - 1) * width + last, rel=1e-12)
    np.testing.assert_array_equal(cache["target"][:-1], x[1:])
    with pytest.raises(ValueError):
        next_vector_target(x, "wrap")


# NORMALIZED ERROR
def test_normalized_error():
    rng = np.random.default_rng(SEED)
    reference = {"a": rng.normal(size=(4, 5)), "b": np.zeros(3)}
    assert normalized_error(reference, reference) == {"a": 0.0, "b": 0.0}

    scaled = {"a": reference["a"] * (1.0 + 2.0**-7), "b": np.zeros(3)}
    assert normalized_error(scaled, reference)["a"] == pytest.approx(2.0**-7, rel=1e-12)

    close = {"a": reference["a"] * (1.0 + 2.0**-8), "b": np.zeros(3)}
    assert over_target(normalized_error(close, reference)) == []

    worse = {"a": reference["a"] * (1.0 + 2.0**-6), "b": np.array([0.0, 1e-30, 0.0])}
    errors = normalized_error(worse, reference)
    assert errors["b"] == float("inf")
    assert over_target(errors) == ["a", "b"]

    with pytest.raises(ValueError):
        normalized_error({"a": np.zeros((5, 4)), "b": np.zeros(3)}, reference)


# REFERENCE WORKLOAD
def test_reference_workload_runs():
    config = LayerConfig(tokens=128, width=256)
    assert (config.heads, config.head_dim, config.ff, config.rank) == (4, 64, 1024, 16)
    rng = np.random.default_rng(SEED)
    params = init_params(config, rng)
    x = rng.normal(0.0, 1.0, (config.tokens, config.width))
    loss, grads = loss_and_grads(params, x, config)
    assert np.isfinite(loss) and loss > 0.0
    assert sorted(grads) == sorted(trainable_names() + ["x"])
    for name, grad in grads.items():
        expected = x.shape if name == "x" else params[name].shape
        assert grad.shape == expected, name
        assert np.all(np.isfinite(grad)), name
